localparam int unsigned Timeout = 800;

task automatic run_test();
  gxa_job  jobs[$];
  gxa_job  job;
  rd_cfg_t rd;

  start_test("top_case_timeout_head");
  verbose_records = 1'b1;

  // in-order answers after 20 cycles, the unanswered burst answers late
  for (int p = 0; p < 2; p++) begin
    rd = rd_cfg_default();
    rd.latency_min = 20;
    rd.latency_max = 20;
    rd.late_cycles = 4 * Timeout;
    u_mem.set_read_config(p, rd);
  end
  reg_write(RegTimeout, Timeout);
  enable_rings(4, 3);

  // the first key row of the only chunk never answers in time
  job = make_job("first key row unanswered", 1, 1, 128, 1, 8);
  job.table_chunks = 1;
  job.nbr_index = '{0};
  layout_job(job);
  add_fault(job, row_addr(job, 0, 0, 0, 0), 64, FaultUnanswered);
  jobs = '{job};
  run_jobs(jobs);

  jobs = '{make_job("next", 8, 1, 64, 2, 32)};
  run_jobs(jobs);

  final_checks();
  finish_test();
endtask
