`include "subnormal_inputs.svh"

task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;

  start_test("top_subnormal");
  enable_rings(4, 3);
  max_inflight = 2;

  // BF16 VALUES
  // Head 0 has only subnormal values, so its output must be exactly zero.
  // Head 1 has subnormal elements among normal ones in keys and values.
  job = subnormal_job("bf16 subnormal values", 8, 2, 64, 2, 32);
  layout_job(job);
  for (int n = 0; n < 2; n++)
  for (int r = 0; r < 32; r++) begin
    subnormal_row(job, n, 0, r, 1'b1);
    if (r % 2 == 0) begin
      sprinkle(job, n, 1, r, 1'b0, 8);
      sprinkle(job, n, 1, r, 1'b1, 8);
    end
  end
  jobs.push_back(job);

  // BF16 KEYS
  // Queries near the top of the range turn a subnormal key into a score
  // near one, so a key that is not flushed moves the weights visibly.
  job = subnormal_job("bf16 subnormal keys", 4, 1, 32, 2, 32);
  job.query_amp = 2.0 ** 127;
  job.scale = 1.0;
  layout_job(job);
  for (int n = 0; n < 2; n++) for (int r = 0; r < 32; r++) subnormal_row(job, n, 0, r, 1'b0);
  jobs.push_back(job);

  // BF16 QUERIES
  // Even queries are subnormal and odd ones sit just above the smallest
  // normal, which must not be flushed.
  job = subnormal_job("bf16 subnormal queries", 8, 1, 32, 2, 32);
  job.key_amp = 2.0 ** 126;
  job.scale = 1.0;
  layout_job(job);
  for (int q = 0; q < 8; q++) begin
    automatic logic [15:0] codes[$];
    for (int j = 0; j < 32; j++)
    codes.push_back(q % 2 ? {1'($urandom), 8'h01, 7'($urandom)} :
                            bf16_subnormal($urandom_range(1)));
    put_query(job, 0, q, codes);
  end
  jobs.push_back(job);

  // INT8 SCALES
  // Subnormal scales pass the zero check and then count as zero. The score
  // scale is large enough that an unflushed key scale gives scores of
  // several units. Head 1 also has subnormal value scales.
  job = subnormal_job("int8 subnormal scales", 4, 2, 32, 1, 32, KvInt8);
  job.query_amp = 1024.0;
  job.scale = 2.0 ** 127;
  layout_job(job);
  for (int h = 0; h < 2; h++)
  for (int r = 0; r < 32; r++) begin
    put_scale(job, 0, h, r, 1'b0, {1'b0, 8'h00, 23'($urandom_range(511, 256))});
    if (h == 1) put_scale(job, 0, h, r, 1'b1, fp32_subnormal(23'h7fffff));
  end
  jobs.push_back(job);

  // SCORE SCALE AND BIAS
  // A subnormal score scale passes the descriptor check and leaves only
  // the biases, and a subnormal bias masks nothing.
  job = subnormal_job("subnormal score scale and bias", 4, 1, 32, 3, 20);
  job.d.bias_en = 1'b1;
  job.nbr_bias = '{32'h0000_0123, 32'h3f80_0000, 32'h8040_0000};
  job.query_amp = 2.0 ** 61;
  job.key_amp = 2.0 ** 61;
  layout_job(job);
  job.d.score_scale = 32'h007f_ffff;
  desc_words(job.d, job.desc_image);
  jobs.push_back(job);

  // POOLED MAX
  // Negative subnormal values flush to -0, which is the maximum.
  job = subnormal_job("pooled max of negative subnormals", 1, 2, 32, 1, 16, KvBf16,
                      ModePoolMax);
  layout_job(job);
  for (int r = 0; r < 16; r++) begin
    subnormal_row(job, 0, 0, r, 1'b1, 1'b1);
    if (r % 2 == 0) sprinkle(job, 0, 1, r, 1'b1, 6);
  end
  jobs.push_back(job);

  run_jobs(jobs);

  final_checks();
  report_statuses();
  report_accuracy(1'b1);
  finish_test();
endtask
