`include "subnormal_inputs.svh"

task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;

  start_test("top_subnormal_fp8");
  enable_rings(4, 3);
  max_inflight = 2;

  // FP8 CODES
  // Head 0 has only subnormal values and head 1 only subnormal keys.
  for (int f = 0; f < 2; f++) begin
    automatic kv_fmt_e fmt = f == 0 ? KvFp8E4m3 : KvFp8E5m2;
    job = subnormal_job(f == 0 ? "e4m3 subnormal codes" : "e5m2 subnormal codes", 8, 2, 32,
                        2, 64, fmt);
    job.query_amp = f == 0 ? 16.0 : 4096.0;
    job.scale = 1.0;
    layout_job(job);
    for (int n = 0; n < 2; n++)
    for (int r = 0; r < 64; r++) begin
      subnormal_row(job, n, 0, r, 1'b1);
      subnormal_row(job, n, 1, r, 1'b0);
      if (r % 4 == 0) sprinkle(job, n, 1, r, 1'b1, 4);
    end
    jobs.push_back(job);
  end

  run_jobs(jobs);

  final_checks();
  report_statuses();
  report_accuracy(1'b1);
  finish_test();
endtask
