task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;

  start_test("top_case_query_prefetch");
  verbose_records = 1'b1;
  enable_rings(4, 3);
  max_inflight = 2;

  // poison on the last beat of query 0
  job = make_job("poisoned query", 8, 1, 128, 2, 32);
  layout_job(job);
  add_fault(job, job.d.query_base + 64 * 3, 64, FaultPoison);
  jobs.push_back(job);

  // nine entries, so the prefetched job reads a two-beat list on port 0
  // while the first job drains
  jobs.push_back(make_job("two-beat list", 1, 1, 128, 9, 1));
  run_jobs(jobs);

  final_checks();
  finish_test();
endtask
