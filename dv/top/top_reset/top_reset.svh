task automatic run_test();
  gxa_job jobs[$];
  gxa_job job;
  rd_cfg_t rd;
  logic [31:0] first_read;

  start_test("top_reset");
  rd = rd_cfg_default();
  rd.latency_min = 20;
  rd.latency_max = 200;
  rd.out_of_order = 1'b1;
  u_mem.set_read_config(0, rd);
  u_mem.set_read_config(1, rd);
  enable_rings(4, 3);

  // a long job and two behind it, cut off by a reset once reads and
  // writes are under way
  job = make_job("cut off", 64, 2, 128, 4, 64);
  layout_job(job);
  post_job(job);
  for (int i = 0; i < 2; i++) begin
    job = make_job($sformatf("queued %0d", i), 8, 1, 128, 2, 64);
    layout_job(job);
    post_job(job);
  end
  ring_doorbell();
  wait (u_mem.wr_log.size() > 4);
  repeat (37) @(posedge clk);
  reset_in_traffic(5, first_read);
  expect_eq("ID read in the first cycle after reset", first_read, IdValue);

  // every register at its reset value
  reg_expect(RegCtrl, 0);
  reg_expect(RegStatus, 0);
  reg_expect(RegJobSize, 1);
  reg_expect(RegJobHead, 0);
  reg_expect(RegCplTail, 0);
  reg_expect(RegNextSeq, 0);
  reg_expect(RegCntJobs, 0);
  reg_expect(RegTimeout, TimeoutReset);
  reg_expect(RegIrqStatus, 0);

  // the engine runs again from clean rings
  enable_rings(4, 3);
  jobs.push_back(make_job("after reset", 16, 2, 128, 3, 64));
  jobs.push_back(make_job("after reset bf16", 8, 1, 64, 2, 65, KvBf16, OutBf16));
  run_jobs(jobs);
  final_checks();

  // a second reset while idle, with a write in the first cycle after it
  reset_in_traffic(3, first_read);
  expect_eq("ID read in the first cycle after the idle reset", first_read, IdValue);
  reg_write(RegIrqEnable, 32'h3);
  reg_expect(RegIrqEnable, 32'h3);

  final_checks();
  finish_test();
endtask
