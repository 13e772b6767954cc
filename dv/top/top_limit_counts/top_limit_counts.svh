// Largest counts a completion record can carry: 512 masked (neighbor, head)
// pairs and 131,072 masked (row, head) pairs, past 16 bits.
function automatic gxa_job every_neighbor(string name, int unsigned queries, int unsigned dim,
                                          int unsigned chunk_len, kv_fmt_e kv_fmt,
                                          mode_e mode);
  gxa_job job = make_job(name, queries, MaxHeads, dim, MaxNeighbors, chunk_len, kv_fmt,
                         OutFp32, mode);
  job.table_chunks = MaxNeighbors;
  for (int n = 0; n < MaxNeighbors; n++) job.nbr_index.push_back(n);
  return job;
endfunction

// Runs one job and checks that the model expects the count the job was
// built for, so the record check covers that count.
task automatic run_one(gxa_job job, int unsigned neighbors, int unsigned rows);
  gxa_job jobs[$];
  jobs.push_back(job);
  run_jobs(jobs);
  $display("%s: %0d cycles, %0d masked neighbor pairs, %0d masked row pairs", job.name,
           job.record_cycle - job.post_cycle, gxa_ref_masked_neighbors(), gxa_ref_masked_rows());
  expect_eq($sformatf("%s: masked neighbors in the model", job.name), gxa_ref_masked_neighbors(),
            neighbors);
  expect_eq($sformatf("%s: masked rows in the model", job.name), gxa_ref_masked_rows(), rows);
  expect_eq($sformatf("%s: no-context mask in the model", job.name), gxa_ref_no_context_mask(),
            16'hffff);
endtask

task automatic run_test();
  gxa_job job;

  start_test("top_limit_counts");
  enable_rings(4, 3);
  max_inflight = 1;
  watchdog_limit = 1_000_000;

  // every neighbor at or past the bound
  job = every_neighbor("every neighbor past the bound", 8, 32, 16, KvBf16, ModeAttention);
  job.table_chunks = 1;
  foreach (job.nbr_index[n]) job.nbr_index[n] = 1 + n;
  run_one(job, MaxNeighbors * MaxHeads, 0);

  // every neighbor masked for every head by a zero INT8 value scale
  job = every_neighbor("every neighbor masked by its scales", 8, 32, 1, KvInt8, ModeAttention);
  layout_job(job);
  for (int n = 0; n < MaxNeighbors; n++)
  for (int h = 0; h < MaxHeads; h++)
  put_word(row_addr(job, n, h, 0, 1'b0) + job.d.vscale_offset, n % 2 ? 32'h8000_0000 : 32'h0);
  run_one(job, MaxNeighbors * MaxHeads, 0);

  // Every value row of the table is poisoned, so each of the 16 x 8,192 rows
  // is masked. Pooled sum reads no keys.
  job = every_neighbor("every row poisoned", 1, 32, MaxChunkLen, KvBf16, ModePoolSum);
  layout_job(job);
  add_fault(job, job.d.table_base + job.d.value_offset,
            longint'(job.table_chunks) * job.d.chunk_stride, FaultPoison);
  run_one(job, 0, MaxHeads * MaxNeighbors * MaxChunkLen);

  final_checks();
  report_statuses();
  finish_test();
endtask
