localparam int unsigned Jobs = 30;

task automatic run_test();
  gxa_job  jobs[$];
  rd_cfg_t rd;
  wr_cfg_t wr;

  start_test("top_random");

  // backpressure and out-of-order answers on every channel
  for (int p = 0; p < 2; p++) begin
    rd = rd_cfg_default();
    rd.latency_min = 5;
    rd.latency_max = 120;
    rd.out_of_order = 1'b1;
    rd.interleave = 1'b1;
    rd.arready_stall = 20;
    rd.rvalid_stall = 20;
    u_mem.set_read_config(p, rd);
  end
  wr = wr_cfg_default();
  wr.latency_min = 1;
  wr.latency_max = 40;
  wr.awready_stall = 20;
  wr.wready_stall = 20;
  wr.bvalid_stall = 20;
  u_mem.set_write_config(wr);
  lite_w_delay_max = 3;
  cpl_return_delay_max = 40;

  enable_rings(3, 2);
  max_inflight = 5;
  for (int i = 0; i < Jobs; i++) jobs.push_back(random_job($sformatf("random %0d", i), 512));
  run_jobs(jobs);

  final_checks();
  report_accuracy(1'b0);
  finish_test();
endtask
