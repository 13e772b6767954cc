// Every input is normal here. Products of a weight and a value can still fall
// below the smallest FP32 normal, and the accuracy bound scales with max|V|.
task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;
  int exponents[5];

  start_test("top_limit_small_values");
  enable_rings(4, 3);
  max_inflight = 1;
  exponents = '{-100, -110, -115, -120, -124};

  // BF16 values of magnitude up to 2^e, scores spanning about +-20
  foreach (exponents[i]) begin
    job = make_job($sformatf("bf16 values below 2^%0d", exponents[i]), 8, 1, 32, 2, 64);
    job.value_amp = 2.0 ** exponents[i];
    job.query_amp = 3.0;
    job.scale = 1.0;
    jobs.push_back(job);
  end

  // INT8 values with value scales near 2^-125
  job = make_job("int8 values scaled near 2^-118", 8, 1, 32, 2, 64, KvInt8);
  layout_job(job);
  foreach (job.nbr_index[n])
  for (int r = 0; r < 64; r++)
  put_word(row_addr(job, job.nbr_index[n], 0, 0, 1'b0) + job.d.vscale_offset + 4 * r,
           to_fp32(uniform(1.0, 2.0) * 2.0 ** -125));
  jobs.push_back(job);
  run_jobs(jobs);

  final_checks();
  report_statuses();
  report_accuracy(1'b1);
  finish_test();
endtask
