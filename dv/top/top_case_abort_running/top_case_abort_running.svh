task automatic run_test();
  gxa_job  jobs [$];
  gxa_job  job;
  rd_cfg_t slow;

  start_test("top_case_abort_running");
  verbose_records = 1'b1;
  enable_rings(4, 3);
  max_inflight = 2;

  // In-order answers after 50 cycles, so the abort lands while row reads
  // of the first tile are in flight, and the next job is posted as soon
  // as the record is in, while the drain may still run.
  slow = rd_cfg_default();
  slow.latency_min = 50;
  slow.latency_max = 50;
  u_mem.set_read_config(0, slow);
  u_mem.set_read_config(1, slow);

  job = make_job("aborted", 1, 1, 128, 2, 64);
  job.abort_after = 300;
  jobs.push_back(job);
  run_jobs(jobs);

  jobs = '{make_job("next", 8, 1, 128, 2, 64)};
  run_jobs(jobs);

  final_checks();
  finish_test();
endtask
