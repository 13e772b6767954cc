task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;
  gxa_job last_head;

  start_test("top_limit_heads");
  enable_rings(4, 3);
  max_inflight = 2;

  // 16 heads of a small shape, INT8 with per-row scales
  job = make_job("16 heads int8", 8, MaxHeads, 64, 3, 40, KvInt8);
  jobs.push_back(job);

  // 16 heads with every row of the last head masked, so the top bit of
  // the no-context mask is the only one set
  last_head = make_job("16 heads, last without context", 4, MaxHeads, 32, 1, 16);
  last_head.table_chunks = 1;
  last_head.nbr_index = '{0};
  layout_job(last_head);
  for (int r = 0; r < 16; r++)
  add_fault(last_head, row_addr(last_head, 0, MaxHeads - 1, r, 1), 64, FaultPoison);
  jobs.push_back(last_head);

  // 16 heads of 32 neighbors, half of them at or past the bound, so the
  // masked neighbor count reaches 256
  job = make_job("16 heads, 32 neighbors half masked", 2, MaxHeads, 32, MaxNeighbors, 4);
  job.table_chunks = 8;
  for (int n = 0; n < MaxNeighbors; n++) job.nbr_index.push_back(n % 2 ? 8 + n : n % 8);
  jobs.push_back(job);

  // 16 heads in pooled mean, BF16 output
  job = make_job("16 heads pooled mean", 1, MaxHeads, 128, 4, 33, KvFp8E5m2, OutBf16,
                 ModePoolMean);
  jobs.push_back(job);

  // 64 queries at head dimension 128 over 16 heads
  job = make_job("64 queries d128 16 heads", MaxQueries, MaxHeads, 128, 2, 64);
  jobs.push_back(job);
  job = make_job("64 queries d128 16 heads bf16 out", MaxQueries, MaxHeads, 128, 1, 65,
                 KvFp8E4m3, OutBf16);
  jobs.push_back(job);
  run_jobs(jobs);

  final_checks();
  report_statuses();
  report_accuracy(1'b1);
  finish_test();
endtask
