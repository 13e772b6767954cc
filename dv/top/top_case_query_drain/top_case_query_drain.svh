task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;

  start_test("top_case_query_drain");
  verbose_records = 1'b1;
  enable_rings(4, 3);
  max_inflight = 2;

  // One 64-token tile over two neighbors, so key and value row reads are
  // already queued in the gather when the poisoned query beat ends the job.
  job = make_job("poisoned query", 1, 1, 64, 2, 24);
  layout_job(job);
  add_fault(job, job.d.query_base, 64, FaultPoison);
  jobs.push_back(job);
  jobs.push_back(make_job("clean after", 8, 1, 64, 2, 32));
  run_jobs(jobs);

  final_checks();
  finish_test();
endtask
