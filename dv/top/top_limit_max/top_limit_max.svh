task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;

  start_test("top_limit_max");
  enable_rings(4, 3);
  max_inflight = 1;

  // Every shape field at its limit, INT8 rows with their scales, FP32
  // output and biases. The job runs about 1.07 million cycles before its
  // record, so the watchdog is raised above that.
  watchdog_limit = 4_000_000;
  job = make_job("every field at its limit", MaxQueries, MaxHeads, 128, MaxNeighbors,
                 MaxChunkLen, KvInt8, OutFp32);
  job.d.bias_en = 1'b1;
  job.table_chunks = MaxNeighbors;
  for (int n = 0; n < MaxNeighbors; n++) job.nbr_index.push_back(n);
  job.nbr_index.shuffle();
  job.scale = 1.0;
  jobs.push_back(job);
  run_jobs(jobs);
  $display("%s: %0d cycles from post to record", job.name, job.record_cycle - job.post_cycle);

  final_checks();
  report_statuses();
  report_accuracy(1'b1);
  finish_test();
endtask
