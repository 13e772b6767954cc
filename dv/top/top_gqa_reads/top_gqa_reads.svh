typedef struct {
  int unsigned heads;
  int unsigned group;
  int unsigned queries;
  int unsigned dim;
  kv_fmt_e     kv_fmt;
} read_case_t;

// No row in these cases is shorter than its footprint by a beat or more, so a
// head's rows are one block of beats with none left unread.
read_case_t cases[] = '{
    '{16, 8, 8, 32, KvBf16},
    '{16, 16, 8, 32, KvBf16},
    '{8, 4, 20, 64, KvInt8},
    '{4, 4, 40, 64, KvBf16},
    '{4, 1, 8, 32, KvInt8}
};

localparam int unsigned Neighbors = 3;
localparam int unsigned ChunkLen = 20;  // INT8 scale vectors of two beats

// largest divisor of the group size whose query rows fit the rows of state
function automatic int unsigned heads_per_pass(int unsigned group, int unsigned queries);
  int unsigned heads = 1;
  for (int unsigned h = 2; h <= group; h++) if (group % h == 0 && h * queries <= StateRows) heads = h;
  return heads;
endfunction

function automatic void expect_beats(string what, longint unsigned seen,
                                     longint unsigned expected);
  checks++;
  if (seen != expected)
    fail($sformatf("%s: %0d beats read, %0d expected", what, seen, expected));
endfunction

// Every beat of the block must be read exactly reads times.
function automatic void expect_each_beat(string what, longint unsigned base, longint unsigned size,
                                         int unsigned reads);
  int unsigned wrong = 0;
  for (longint unsigned a = base; a < base + size; a += 64)
  if (u_mem.reads_of_beat(a) != reads) wrong++;
  checks++;
  if (wrong != 0) fail($sformatf("%s: %0d beats not read %0d times", what, wrong, reads));
endfunction

function automatic void check_reads(gxa_job job, int unsigned group);
  int unsigned pass_heads = heads_per_pass(group, job.d.query_count);
  int unsigned reads = group / pass_heads;
  int unsigned kv_heads = job.kv_heads();
  int unsigned row_beats = job.footprint() / 64;
  int unsigned scale_beats = (4 * job.d.chunk_len + 63) / 64;
  longint unsigned head_bytes = longint'(job.d.chunk_len) * job.d.row_stride;
  longint unsigned table_expected = 0;
  bit int8 = job.d.kv_fmt == KvInt8;

  // queries and list
  expect_each_beat($sformatf("%s: queries", job.name), job.d.query_base,
                   2 * longint'(job.d.head_count) * job.d.query_count * job.d.head_dim, 1);
  expect_each_beat($sformatf("%s: neighbor list", job.name), job.d.nbr_base,
                   64 * longint'((job.d.nbr_count + 7) / 8), 1);

  // rows and scales of each key/value head
  for (int unsigned j = 0; j < kv_heads; j++) begin
    longint unsigned seen[4] = '{0, 0, 0, 0};
    longint unsigned one_read = longint'(job.d.nbr_count) * job.d.chunk_len * row_beats;
    longint unsigned one_scale_read = longint'(job.d.nbr_count) * scale_beats;
    foreach (job.nbr_index[n]) begin
      longint unsigned base = row_addr(job, job.nbr_index[n], j, 0, 0);
      string where = $sformatf("%s: chunk %0d kv head %0d", job.name, job.nbr_index[n], j);
      seen[0] += u_mem.beats_read(base, head_bytes);
      seen[1] += u_mem.beats_read(base + job.d.value_offset, head_bytes);
      expect_each_beat({where, " key rows"}, base, head_bytes, reads);
      expect_each_beat({where, " value rows"}, base + job.d.value_offset, head_bytes, reads);
      if (int8) begin
        seen[2] += u_mem.beats_read(base + job.d.kscale_offset, 4 * longint'(job.d.chunk_len));
        seen[3] += u_mem.beats_read(base + job.d.vscale_offset, 4 * longint'(job.d.chunk_len));
        expect_each_beat({where, " key scales"}, base + job.d.kscale_offset,
                         4 * longint'(job.d.chunk_len), reads);
        expect_each_beat({where, " value scales"}, base + job.d.vscale_offset,
                         4 * longint'(job.d.chunk_len), reads);
      end
    end
    $display("%s: kv head %0d read %0d times (Hp %0d), key beats %0d of %0d, value beats %0d of %0d%s",
             job.name, j, reads, pass_heads, seen[0], reads * one_read, seen[1], reads * one_read,
             int8 ? $sformatf(", scale beats %0d and %0d of %0d", seen[2], seen[3],
                              reads * one_scale_read) : "");
    expect_beats($sformatf("%s: key rows of kv head %0d", job.name, j), seen[0], reads * one_read);
    expect_beats($sformatf("%s: value rows of kv head %0d", job.name, j), seen[1],
                 reads * one_read);
    table_expected += 2 * reads * one_read;
    if (int8) begin
      expect_beats($sformatf("%s: key scales of kv head %0d", job.name, j), seen[2],
                   reads * one_scale_read);
      expect_beats($sformatf("%s: value scales of kv head %0d", job.name, j), seen[3],
                   reads * one_scale_read);
      table_expected += 2 * reads * one_scale_read;
    end
  end

  // nothing else of the table, such as the unlisted chunk or a wrong head
  expect_beats($sformatf("%s: whole table", job.name),
               u_mem.beats_read(job.d.table_base, 4 * longint'(job.d.value_offset)),
               table_expected);
endfunction

task automatic run_test();
  gxa_job jobs[$];
  rd_cfg_t rd;

  start_test("top_gqa_reads");
  rd = rd_cfg_default();
  rd.latency_min = 5;
  rd.latency_max = 60;
  rd.out_of_order = 1'b1;
  rd.interleave = 1'b1;
  rd.arready_stall = 10;
  rd.rvalid_stall = 10;
  u_mem.set_read_config(0, rd);
  u_mem.set_read_config(1, rd);
  enable_rings(4, 3);

  foreach (cases[i]) begin
    automatic read_case_t c = cases[i];
    automatic gxa_job job = make_job(
        $sformatf("h%0d g%0d q%0d", c.heads, c.group, c.queries),
        c.queries, c.heads, c.dim, Neighbors, ChunkLen, c.kv_fmt, OutFp32, ModeAttention,
        c.group);
    job.table_chunks = Neighbors + 1;
    job.nbr_index = '{2, 0, 3};
    jobs.push_back(job);
  end
  u_mem.clear_read_counts();
  run_jobs(jobs);
  wait_quiet();

  foreach (jobs[i]) check_reads(jobs[i], cases[i].group);

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
