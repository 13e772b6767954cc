task automatic run_test();
  gxa_job jobs[$];
  rd_cfg_t rd;
  int unsigned sent;

  start_test("top_stray");

  // Stray beats arrive on IDs with no burst outstanding, in every phase of
  // the jobs: descriptor and list fetch, queries, rows and idle cycles.
  for (int p = 0; p < 2; p++) begin
    rd = rd_cfg_default();
    rd.latency_min = 5;
    rd.latency_max = 60;
    rd.out_of_order = 1'b1;
    rd.interleave = 1'b1;
    rd.rvalid_stall = 10;
    rd.stray_ppm = 5_000;
    u_mem.set_read_config(p, rd);
  end
  enable_rings(4, 3);
  max_inflight = 3;

  jobs.push_back(make_job("bf16", 8, 1, 128, 2, 64));
  jobs.push_back(make_job("fp8 two heads", 16, 2, 64, 3, 40, KvFp8E4m3));
  jobs.push_back(make_job("int8 bf16 out", 4, 1, 96, 4, 20, KvInt8, OutBf16));
  jobs.push_back(make_job("pooled sum", 1, 2, 128, 3, 32, KvBf16, OutFp32, ModePoolSum));
  for (int i = 0; i < 6; i++) jobs.push_back(random_job($sformatf("random %0d", i), 256));
  run_jobs(jobs);

  // idle bus, strays only
  repeat (2000) @(posedge clk);
  for (int p = 0; p < 2; p++) begin
    rd = rd_cfg_default();
    u_mem.set_read_config(p, rd);
  end
  jobs = '{make_job("clean after", 8, 1, 64, 2, 32)};
  run_jobs(jobs);

  sent = u_mem.stray_sent[0] + u_mem.stray_sent[1];
  $display("%0d stray beats sent (%0d on port 0)", sent, u_mem.stray_sent[0]);
  if (sent < 20) fail($sformatf("only %0d stray beats sent, too few to test the counter", sent));
  final_checks();
  report_accuracy(1'b0);
  finish_test();
endtask
