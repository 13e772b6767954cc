task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;

  start_test("top_back_to_back");
  enable_rings(3, 2);
  max_inflight = 4;

  // shapes, output bases and formats changing every job
  jobs.push_back(make_job("d128 fp32", 16, 1, 128, 2, 64, KvBf16, OutFp32));
  jobs.push_back(make_job("d32 bf16", 4, 2, 32, 3, 17, KvBf16, OutBf16));
  jobs.push_back(make_job("d96 fp32 e4m3", 9, 1, 96, 2, 40, KvFp8E4m3, OutFp32));
  jobs.push_back(make_job("d64 bf16 e5m2", 24, 1, 64, 1, 70, KvFp8E5m2, OutBf16));
  jobs.push_back(make_job("d128 fp32 int8", 8, 2, 128, 2, 33, KvInt8, OutFp32));
  jobs.push_back(make_job("pool sum", 1, 2, 64, 3, 20, KvBf16, OutFp32, ModePoolSum));
  jobs.push_back(make_job("pool mean", 1, 1, 128, 2, 65, KvBf16, OutBf16, ModePoolMean));
  jobs.push_back(make_job("pool max", 1, 3, 32, 2, 9, KvBf16, OutFp32, ModePoolMax));
  foreach (jobs[i]) jobs[i].out_offset = $urandom_range(40);

  // falling head dimension after rows with non-finite elements
  job = make_job("d128 nan rows", 8, 1, 128, 2, 64, KvBf16, OutFp32);
  job.nan_rows = 6;
  jobs.push_back(job);
  job = make_job("d64 after nan", 8, 1, 64, 2, 64, KvBf16, OutFp32);
  jobs.push_back(job);
  job = make_job("d32 after nan", 8, 1, 32, 2, 64, KvBf16, OutBf16);
  jobs.push_back(job);
  job = make_job("d128 nan passed on", 8, 1, 128, 2, 64, KvBf16, OutFp32);
  job.nan_rows = 2;
  job.d.nan_propagate = 1'b1;
  jobs.push_back(job);
  job = make_job("d96 after nan", 8, 1, 96, 2, 64, KvBf16, OutFp32);
  jobs.push_back(job);

  run_jobs(jobs);

  final_checks();
  report_accuracy(1'b0);
  finish_test();
endtask
