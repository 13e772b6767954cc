// GROUPED JOBS
function automatic gxa_job grouped_job(string name, int unsigned queries, int unsigned heads,
                                       int unsigned group, int unsigned neighbors,
                                       int unsigned chunk_len, kv_fmt_e kv_fmt = KvBf16);
  gxa_job job = make_job(name, queries, heads, 32, neighbors, chunk_len, kv_fmt);
  job.d.group_size_m1 = 4'(group - 1);
  job.keep_output = 1'b1;
  return job;
endfunction

// The format word is patched after layout, so the field reaches memory
// whether or not the descriptor image builder knows it.
function automatic void place(gxa_job job);
  layout_job(job);
  job.desc_image[DescOffFormat/4][DescFormatGroupLsb+:4] = job.d.group_size_m1;
endfunction

function automatic void copy_beats(longint unsigned from, longint unsigned to, int unsigned beats);
  for (int b = 0; b < beats; b++)
  put_beat(to + 64 * longint'(b), u_mem.read_beat(from + 64 * longint'(b)));
endfunction

// The same job with a group size of one, every query head reading its own
// copy of its key/value head's rows and scales, and the same queries.
function automatic gxa_job copy_job(gxa_job grouped);
  gxa_job job = make_job({grouped.name, ", copy"}, grouped.d.query_count, grouped.d.head_count,
                         grouped.d.head_dim, grouped.d.nbr_count, grouped.d.chunk_len,
                         grouped.d.kv_fmt, grouped.d.out_fmt, grouped.d.mode);
  int unsigned group = int'(grouped.d.group_size_m1) + 1;
  int unsigned row_beats = grouped.footprint() / 64;
  int unsigned scale_beats = (4 * grouped.d.chunk_len + 63) / 64;
  job.d.bias_en = grouped.d.bias_en;
  job.d.nan_propagate = grouped.d.nan_propagate;
  job.scale = grouped.scale;
  job.table_chunks = grouped.table_chunks;
  job.nbr_index = grouped.nbr_index;
  job.nbr_bias = grouped.nbr_bias;
  job.share_queries = grouped.d.query_base;
  job.keep_output = 1'b1;
  layout_job(job);

  for (int n = 0; n < job.table_chunks; n++) begin
    for (int h = 0; h < job.d.head_count; h++) begin
      for (int r = 0; r < job.d.chunk_len; r++) begin
        for (int v = 0; v < 2; v++)
        copy_beats(row_addr(grouped, n, h / group, r, v), row_addr(job, n, h, r, v), row_beats);
      end
      if (job.d.kv_fmt == KvInt8) begin
        copy_beats(row_addr(grouped, n, h / group, 0, 0) + grouped.d.kscale_offset,
                   row_addr(job, n, h, 0, 0) + job.d.kscale_offset, scale_beats);
        copy_beats(row_addr(grouped, n, h / group, 0, 0) + grouped.d.vscale_offset,
                   row_addr(job, n, h, 0, 0) + job.d.vscale_offset, scale_beats);
      end
    end
  end
  return job;
endfunction

function automatic logic [511:0] record_of(gxa_job job);
  return u_mem.read_beat(CplRingBase + 64 * longint'(job.seq % cpl_size()));
endfunction

// Status, detail, counts, no-context mask and every output word must match.
function automatic void compare_copy(gxa_job grouped, gxa_job copy);
  logic [511:0] a = record_of(grouped);
  logic [511:0] b = record_of(copy);
  int unsigned words = int'(grouped.out_bytes() / 4);
  int unsigned bad = 0;
  expect_eq({grouped.name, ": status against the copy"}, a[7:0], b[7:0]);
  expect_eq({grouped.name, ": detail against the copy"}, a[15:8], b[15:8]);
  expect_eq({grouped.name, ": no-context mask against the copy"}, a[127:112], b[127:112]);
  expect_eq({grouped.name, ": masked neighbors against the copy"}, a[143:128], b[143:128]);
  expect_eq({grouped.name, ": masked rows against the copy"}, a[191:160], b[191:160]);
  for (int w = 0; w < words; w++) begin
    logic [31:0] x = get_word(grouped.d.out_base + 4 * longint'(w));
    logic [31:0] y = get_word(copy.d.out_base + 4 * longint'(w));
    checks++;
    if (x !== y) begin
      bad++;
      if (bad <= 4) $display("%s: word %0d %h, copy %h", grouped.name, w, x, y);
    end
  end
  if (bad != 0) fail($sformatf("%s: %0d output words differ from the copy job", grouped.name, bad));
endfunction

// Bursts of the job that cover key row 0 of the first neighbor's chunk in
// key/value head 0, one a pass of that head when the list names distinct
// chunks.
function automatic int unsigned first_key_row_reads(gxa_job job);
  longint unsigned row = row_addr(job, job.nbr_index[0], 0, 0, 0);
  int unsigned reads = 0;
  foreach (u_mem.rd_log[i])
  if (u_mem.rd_log[i].issue_cycle >= job.post_cycle && u_mem.rd_log[i].issue_cycle <= job.record_cycle &&
      row >= u_mem.rd_log[i].addr && row < u_mem.rd_log[i].addr + 64 * longint'(u_mem.rd_log[i].beats))
    reads++;
  return reads;
endfunction

task automatic run_test();
  gxa_job jobs[$];
  gxa_job grouped;
  gxa_job copy;
  int unsigned queries[4] = '{4, 3, 2, 1};
  int unsigned pass_heads[4] = '{1, 1, 2, 2};
  kv_fmt_e formats[4] = '{KvBf16, KvInt8, KvFp8E4m3, KvBf16};

  start_test("top_gqa_reduced");
  gxa_ref_set_reduced(1);
  verbose_records = 1'b1;
  enable_rings(6, 6);
  max_inflight = 1;

  jobs = '{make_job("plain before", 4, 2, 32, 2, 16)};
  run_jobs(jobs);

  // H 2 G 2 with Nq 4, 3, 2 and 1. Hp is 1, 1, 2 and 2, because two
  // heads of 4 or 3 queries would need more than the 4 rows of state.
  foreach (queries[i]) begin
    grouped = grouped_job($sformatf("h 2 g 2 q %0d", queries[i]), queries[i], 2, 2, 3, 11 + i,
                          formats[i]);
    grouped.d.bias_en = i == 3;
    grouped.table_chunks = 4;
    grouped.nbr_index = '{2, 0, 3};
    place(grouped);
    copy = copy_job(grouped);
    jobs = '{grouped, copy};
    run_jobs(jobs);
    expect_eq($sformatf("%s: status", grouped.name), record_of(grouped) & 8'hff, StatusOk);
    compare_copy(grouped, copy);
    expect_eq($sformatf("%s: reads of key/value head 0 (group size / Hp)", grouped.name),
              first_key_row_reads(grouped), 2 / pass_heads[i]);
  end

  jobs = '{make_job("plain after", 3, 2, 32, 4, 16, KvFp8E5m2)};
  run_jobs(jobs);

  final_checks();
  report_accuracy(1'b0);
  finish_test();
endtask
