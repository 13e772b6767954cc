localparam int unsigned Jobs = 3;
localparam real Target = 85.0;

task automatic run_test();
  gxa_job jobs[$];
  rd_cfg_t rd;
  wr_cfg_t wr;
  longint unsigned macs = 0;
  longint unsigned cycles;
  real utilization;

  start_test("top_util");

  // 200-cycle latency and 10% random ready stalls
  rd = rd_cfg_default();
  rd.latency_min = 200;
  rd.latency_max = 200;
  rd.out_of_order = 1'b1;
  rd.arready_stall = 10;
  rd.rvalid_stall = 10;
  u_mem.set_read_config(0, rd);
  u_mem.set_read_config(1, rd);
  wr = wr_cfg_default();
  wr.latency_min = 200;
  wr.latency_max = 200;
  wr.awready_stall = 10;
  wr.wready_stall = 10;
  u_mem.set_write_config(wr);
  enable_rings(4, 3);
  max_inflight = 4;

  for (int i = 0; i < Jobs; i++) begin
    automatic gxa_job job = make_job($sformatf("target shape %0d", i), 64, 1, 128, 16, 128);
    job.table_chunks = 16;
    for (int n = 0; n < 16; n++) job.nbr_index.push_back(n);
    layout_job(job);
    jobs.push_back(job);
    macs += job.macs(16 * 128);
  end
  first_doorbell = 0;
  run_jobs(jobs);

  cycles = last_record - first_doorbell;
  utilization = 100.0 * real'(macs) / (2048.0 * real'(cycles));
  $display("utilization %0.1f%% (target 85%%) over %0d jobs, %0d cycles", utilization, Jobs,
           cycles);
  if (utilization < Target)
    fail($sformatf("utilization %0.1f%% below the 85%% target", utilization));

  final_checks();
  finish_test();
endtask
