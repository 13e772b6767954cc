typedef struct {
  int unsigned heads;
  int unsigned group;
  mode_e       mode;
  int unsigned corrupt;  // earlier check also broken, 0 for none
  int unsigned detail;  // expected
} malformed_t;

function automatic gxa_job grouped_job(string name, int unsigned queries, int unsigned heads,
                                       int unsigned group, int unsigned neighbors,
                                       int unsigned chunk_len, mode_e mode = ModeAttention);
  return make_job(name, queries, heads, 32, neighbors, chunk_len, KvBf16, OutFp32, mode, group);
endfunction

// Checked whatever the status, before the region is laid out again.
function automatic void expect_no_job_reads(gxa_job job);
  int unsigned reads = 0;
  foreach (u_mem.rd_log[i]) begin
    if (u_mem.rd_log[i].issue_cycle >= job.post_cycle && u_mem.rd_log[i].addr >= job.region_lo &&
        u_mem.rd_log[i].addr < job.region_hi) begin
      if (reads == 0)
        $display("%s: first read beyond the descriptor at %h (%s)", job.name,
                 u_mem.rd_log[i].addr, beat_place(job, u_mem.rd_log[i].addr));
      reads++;
    end
  end
  checks++;
  if (reads != 0) fail($sformatf("%s: %0d reads beyond the descriptor", job.name, reads));
endfunction

function automatic void expect_rejected(gxa_job job, int unsigned detail);
  logic [511:0] r = job.record;
  expect_eq({job.name, ": status"}, r[7:0], StatusDescInvalid);
  expect_eq({job.name, ": detail"}, r[15:8], detail);
  expect_eq({job.name, ": tag"}, r[95:64], job.d.tag);
  expect_eq({job.name, ": no-context mask"}, r[127:112], 0);
  expect_eq({job.name, ": masked neighbors"}, r[143:128], 0);
  expect_eq({job.name, ": masked rows"}, r[191:160], 0);
  expect_no_job_reads(job);
endfunction

function automatic void expect_ok(gxa_job job);
  logic [511:0] r = job.record;
  expect_eq({job.name, ": status"}, r[7:0], StatusOk);
endfunction

// A valid job of its own shape, grouped or not, picked from a short list.
function automatic gxa_job good_job(int unsigned index);
  case (index % 6)
    0: return grouped_job("good h 4 g 2 q 4", 4, 4, 2, 2, 16);
    1: return grouped_job("good h 16 g 16 q 2", 2, 16, 16, 1, 8);
    2: return grouped_job("good h 12 g 3 q 5", 5, 12, 3, 2, 9);
    3: return grouped_job("good plain h 3 q 6", 6, 3, 1, 2, 12);
    4: return grouped_job("good h 8 g 8 q 9", 9, 8, 8, 1, 10);
    default: return grouped_job("good pooled mean h 5", 1, 5, 1, 3, 7, ModePoolMean);
  endcase
endfunction

task automatic run_test();
  gxa_job jobs[$];
  gxa_job bad;
  gxa_job good;
  malformed_t cases[$];
  mode_e pooled[3] = '{ModePoolSum, ModePoolMean, ModePoolMax};

  start_test("top_gqa_malformed");
  verbose_records = 1'b1;
  enable_rings(7, 7);
  max_inflight = 3;

  // head count not a multiple of the group size
  cases.push_back('{5, 2, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{4, 3, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{6, 4, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{8, 5, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{9, 6, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{10, 7, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{12, 8, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{16, 9, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{16, 10, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{1, 11, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{13, 12, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{12, 13, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{16, 14, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{14, 15, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{8, 16, ModeAttention, 0, DetailGroupSize});
  cases.push_back('{15, 16, ModeAttention, 0, DetailGroupSize});

  // pooled with a group size above one
  cases.push_back('{4, 2, ModePoolSum, 0, DetailGroupPooled});
  cases.push_back('{16, 16, ModePoolMean, 0, DetailGroupPooled});
  cases.push_back('{6, 3, ModePoolMax, 0, DetailGroupPooled});
  cases.push_back('{2, 2, ModePoolMean, 0, DetailGroupPooled});

  // both new checks fail
  cases.push_back('{3, 2, ModePoolMean, 0, DetailGroupSize});
  cases.push_back('{5, 4, ModePoolMax, 0, DetailGroupSize});
  cases.push_back('{1, 16, ModePoolSum, 0, DetailGroupSize});

  // an earlier check fails as well
  cases.push_back('{6, 4, ModeAttention, DetailReserved, DetailReserved});
  cases.push_back('{6, 4, ModeAttention, DetailHeadCount, DetailHeadCount});
  cases.push_back('{4, 2, ModePoolSum, DetailNbrCount, DetailNbrCount});
  cases.push_back('{10, 3, ModeAttention, DetailKvFormat, DetailKvFormat});
  cases.push_back('{6, 4, ModeAttention, DetailTableAlign, DetailTableAlign});
  cases.push_back('{2, 2, ModePoolMax, DetailOutAlign, DetailOutAlign});
  cases.push_back('{6, 4, ModeAttention, DetailOutSize, DetailOutSize});
  cases.push_back('{3, 2, ModePoolMean, DetailOutSize, DetailOutSize});

  // VALID BEFORE
  good = good_job(0);
  jobs = '{good};
  run_jobs(jobs);
  expect_ok(good);

  // MALFORMED, EACH BETWEEN VALID JOBS
  // A valid job runs ahead of each malformed one, so the malformed
  // descriptor is fetched and checked while the engine is busy.
  foreach (cases[i]) begin
    bad = grouped_job($sformatf("h %0d g %0d mode %0d break %0d", cases[i].heads, cases[i].group,
                                cases[i].mode, cases[i].corrupt), 4, cases[i].heads, cases[i].group,
                      2, 8, cases[i].mode);
    bad.corrupt = cases[i].corrupt;
    good = good_job(i + 1);
    jobs = '{good, bad};
    run_jobs(jobs);
    expect_ok(good);
    expect_rejected(bad, cases[i].detail);
  end

  // DRAWN BY THE ENVIRONMENT
  // The group size is drawn to break the check, the head count and mode
  // are drawn here.
  for (int i = 0; i < 4; i++) begin
    bad = grouped_job($sformatf("drawn break %0d", i < 2 ? DetailGroupSize : DetailGroupPooled),
                      5, (i % 2) ? 12 : 2 * $urandom_range(8, 1) + (i < 2), 1, 2, 8);
    bad.corrupt = i < 2 ? DetailGroupSize : DetailGroupPooled;
    good = good_job(i);
    jobs = '{bad, good};
    run_jobs(jobs);
    $display("%s: %s", bad.name, bad.shape());
    expect_rejected(bad, bad.corrupt);
    expect_ok(good);
  end

  // GROUP FIELD ZERO
  // Plain descriptors of every mode, with the field and every other
  // reserved bit zero.
  jobs.delete();
  for (int m = 0; m < 4; m++) begin
    good = grouped_job($sformatf("field zero mode %0d", m), 3, 2, 1, 2, 10, mode_e'(m));
    layout_job(good);
    expect_eq({good.name, ": format word reserved bits"},
              good.desc_image[DescOffFormat/4] & ~DescFormatUsedBits, 0);
    for (int w = 'h54 / 4; w < 32; w++)
    expect_eq($sformatf("%s: reserved word %0d", good.name, w), good.desc_image[w], 0);
    expect_eq({good.name, ": group field"},
              good.desc_image[DescOffFormat/4][DescFormatGroupLsb+:4], 0);
    jobs.push_back(good);
  end
  run_jobs(jobs);
  foreach (jobs[i]) expect_ok(jobs[i]);

  // VALID AFTER
  for (int i = 0; i < 6; i++) begin
    good = good_job(i);
    jobs = '{good};
    run_jobs(jobs);
    expect_ok(good);
  end

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
