// FAULT PLACEMENT
function automatic void fault_row(gxa_job job, int unsigned neighbor, int unsigned kv_head,
                                  int unsigned row, bit value, int kind);
  add_fault(job, row_addr(job, job.nbr_index[neighbor], kv_head, row, value), 64, kind);
endfunction

function automatic void fault_scales(gxa_job job, int unsigned neighbor, int unsigned kv_head,
                                     bit value, int kind);
  add_fault(job, row_addr(job, job.nbr_index[neighbor], kv_head, 0, 0) +
            (value ? job.d.vscale_offset : job.d.kscale_offset), 64, kind);
endfunction

function automatic void set_scale(gxa_job job, int unsigned neighbor, int unsigned kv_head,
                                  int unsigned row, bit value, logic [31:0] bits);
  put_word(row_addr(job, job.nbr_index[neighbor], kv_head, 0, 0) +
           (value ? job.d.vscale_offset : job.d.kscale_offset) + 4 * row, bits);
endfunction

// Poisons every value row of one key/value head, so each pass of that head
// has no unmasked row.
function automatic void mask_kv_head(gxa_job job, int unsigned kv_head);
  for (int n = 0; n < job.d.nbr_count; n++)
    if (job.nbr_index[n] < job.table_chunks)
      for (int r = 0; r < job.d.chunk_len; r++) fault_row(job, n, kv_head, r, 1, FaultPoison);
endfunction

// PAIR RUN
gxa_job grouped_jobs[$];
gxa_job copy_jobs[$];

function automatic gxa_job grouped_job(string name, int unsigned queries, int unsigned heads,
                                       int unsigned group, int unsigned neighbors,
                                       int unsigned chunk_len, kv_fmt_e kv_fmt,
                                       out_fmt_e out_fmt);
  gxa_job job = make_job(name, queries, heads, 32, neighbors, chunk_len, kv_fmt, out_fmt,
                         ModeAttention, group);
  job.table_chunks = neighbors + 2;
  return job;
endfunction

task automatic run_pair(gxa_job grouped);
  gxa_job copy = copy_job(grouped);
  gxa_job jobs[$] = '{grouped, copy};
  check_copy_model(grouped, copy);
  run_jobs(jobs);
  check_copy(grouped, copy);
  grouped_jobs.push_back(grouped);
  copy_jobs.push_back(copy);
endtask

task automatic run_test();
  gxa_job job;

  start_test("top_gqa_copy");
  enable_rings(4, 3);
  max_inflight = 2;

  // BF16, poison on key and value rows of both key/value heads, an index at the bound
  job = grouped_job("bf16 poison", 4, 8, 4, 3, 16, KvBf16, OutFp32);
  job.table_chunks = 4;
  job.nbr_index = '{0, 4, 2};
  layout_job(job);
  fault_row(job, 0, 0, 2, 0, FaultPoison);
  fault_row(job, 2, 1, 5, 1, FaultPoison);
  fault_row(job, 2, 1, 9, 0, FaultPoison);
  fault_row(job, 2, 1, 9, 1, FaultPoison);
  run_pair(job);

  // BF16 with SLVERR and DECERR rows and non-finite elements
  job = grouped_job("bf16 slverr nan rows", 5, 6, 3, 2, 20, KvBf16, OutBf16);
  job.nan_rows = 3;
  layout_job(job);
  fault_row(job, 0, 1, 0, 0, FaultSlverr);
  fault_row(job, 1, 0, 19, 1, FaultSlverr);
  fault_row(job, 1, 1, 7, 1, FaultDecerr);
  run_pair(job);

  // FP8 E4M3, one pass of 64 rows a key/value head, non-finite rows and poison
  job = grouped_job("e4m3 nan rows", 8, 16, 8, 2, 24, KvFp8E4m3, OutBf16);
  job.nan_rows = 4;
  layout_job(job);
  fault_row(job, 0, 1, 3, 1, FaultPoison);
  fault_row(job, 1, 0, 23, 0, FaultSlverr);
  run_pair(job);

  // FP8 E5M2 with non-finite rows passed on
  job = grouped_job("e5m2 nan passed on", 8, 4, 2, 2, 16, KvFp8E5m2, OutFp32);
  job.d.nan_propagate = 1'b1;
  job.nan_rows = 2;
  layout_job(job);
  fault_row(job, 1, 1, 4, 0, FaultPoison);
  run_pair(job);

  // INT8, one key/value head for every query head: zero and NaN scales and a
  // SLVERR scale beat on three of four neighbors
  job = grouped_job("int8 bad scales", 8, 8, 8, 4, 12, KvInt8, OutFp32);
  job.nbr_index = '{1, 3, 4, 0};
  layout_job(job);
  set_scale(job, 0, 0, 5, 0, 32'h0000_0000);
  set_scale(job, 1, 0, 11, 1, 32'h7fc0_0000);
  fault_scales(job, 2, 0, 1, FaultSlverr);
  run_pair(job);

  // INT8 with BF16 output, poisoned and negative-zero scales
  job = grouped_job("int8 scales bf16 out", 3, 12, 4, 2, 20, KvInt8, OutBf16);
  job.nan_rows = 2;
  layout_job(job);
  fault_scales(job, 0, 2, 1, FaultPoison);
  set_scale(job, 1, 1, 19, 0, 32'h8000_0000);
  set_scale(job, 1, 0, 2, 1, 32'hff80_0000);
  fault_row(job, 0, 0, 6, 1, FaultSlverr);
  run_pair(job);

  // every row of key/value head 1 masked: query heads 4 to 7 without context
  job = grouped_job("one pass masked bf16", 16, 8, 4, 2, 16, KvBf16, OutFp32);
  layout_job(job);
  mask_kv_head(job, 1);
  fault_row(job, 0, 0, 3, 0, FaultPoison);
  run_pair(job);

  // two passes a key/value head, both of head 2 without rows through bad scales
  job = grouped_job("one pass masked int8", 32, 16, 4, 2, 8, KvInt8, OutBf16);
  layout_job(job);
  fault_scales(job, 0, 2, 0, FaultPoison);
  set_scale(job, 1, 2, 3, 1, 32'h0000_0000);
  fault_row(job, 1, 3, 1, 0, FaultPoison);
  run_pair(job);

  // FP8 E5M2, every row of a pass masked by non-finite elements and
  // SLVERR, next to an out-of-bound neighbor
  job = grouped_job("one pass masked e5m2", 8, 4, 2, 2, 4, KvFp8E5m2, OutFp32);
  job.table_chunks = 3;
  job.nbr_index = '{2, 3};
  layout_job(job);
  for (int r = 0; r < 4; r++) fault_row(job, 0, 0, r, r % 2, FaultSlverr);
  fault_row(job, 0, 1, 2, 1, FaultPoison);
  run_pair(job);

  // out-of-bound indices and a non-finite bias mask entries for every query head
  job = grouped_job("bounds and bias", 4, 4, 4, 4, 16, KvFp8E4m3, OutBf16);
  job.d.bias_en = 1'b1;
  job.table_chunks = 3;
  job.nbr_index = '{0, 3, 32'hffff_fff0, 2};
  job.nbr_bias = '{32'h3f80_0000, 32'h0, 32'h0, 32'h7f80_0000};
  layout_job(job);
  fault_row(job, 0, 0, 15, 1, FaultDecerr);
  run_pair(job);

  // poison on a list beat masks its entries as a whole
  job = grouped_job("list poison", 4, 6, 2, 9, 8, KvBf16, OutFp32);
  layout_job(job);
  add_fault(job, job.d.nbr_base + 64, 64, FaultPoison);
  fault_row(job, 0, 2, 1, 1, FaultPoison);
  run_pair(job);

  // a query beat with SLVERR ends both jobs
  job = grouped_job("query slverr", 8, 4, 2, 2, 16, KvBf16, OutFp32);
  layout_job(job);
  add_fault(job, job.d.query_base + 64 * (3 * 8 + 5), 64, FaultSlverr);
  run_pair(job);

  // an output beat with a write SLVERR
  job = grouped_job("write slverr", 4, 4, 4, 2, 16, KvInt8, OutFp32);
  layout_job(job);
  add_fault(job, job.d.out_base + 64 * 5, 64, FaultWriteSlverr);
  fault_row(job, 1, 0, 0, 0, FaultPoison);
  run_pair(job);

  final_checks();
  report_statuses();
  report_accuracy(1'b0);
  finish_test();
endtask
