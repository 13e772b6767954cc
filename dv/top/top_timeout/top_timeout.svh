localparam int unsigned Timeout = 800;

task automatic expect_drained(string after);
  wait_quiet();
  expect_eq($sformatf("port 0 bursts outstanding after %s", after), outstanding[0], 0);
  expect_eq($sformatf("port 1 bursts outstanding after %s", after), outstanding[1], 0);
  reg_expect(RegStatus, 0, 32'h1 << StatusBitBusy);
endtask

task automatic run_test();
  gxa_job  jobs[$];
  gxa_job  job;
  rd_cfg_t rd;

  start_test("top_timeout");
  verbose_records = 1'b1;
  reg_expect(RegTimeout, 32'h0010_0000);

  // Unanswered bursts answer late, well after the timeout, so the
  // quarantined ID returns and the bus is quiet again before the next job.
  for (int p = 0; p < 2; p++) begin
    rd = rd_cfg_default();
    rd.latency_min = 5;
    rd.latency_max = 40;
    rd.out_of_order = 1'b1;
    rd.late_cycles = 4 * Timeout;
    u_mem.set_read_config(p, rd);
  end
  reg_write(RegTimeout, Timeout);
  reg_expect(RegTimeout, Timeout);
  enable_rings(4, 3);
  max_inflight = 1;

  // KEY ROW ON PORT 0
  job = make_job("key row unanswered", 8, 1, 128, 4, 32);
  job.table_chunks = 4;
  job.nbr_index = '{0, 1, 2, 3};
  layout_job(job);
  add_fault(job, row_addr(job, 2, 0, 7, 0), 64, FaultUnanswered);
  jobs = '{job, make_job("clean after key timeout", 8, 1, 64, 2, 32)};
  run_jobs(jobs[0:0]);
  expect_drained("a port 0 timeout");
  run_jobs(jobs[1:1]);

  // VALUE ROW ON PORT 1
  job = make_job("value row unanswered", 4, 2, 64, 3, 40);
  job.table_chunks = 3;
  job.nbr_index = '{2, 0, 1};
  layout_job(job);
  add_fault(job, row_addr(job, 1, 1, 39, 1), 64, FaultUnanswered);
  jobs = '{job, make_job("clean after value timeout", 8, 1, 128, 2, 64)};
  run_jobs(jobs[0:0]);
  expect_drained("a port 1 timeout");
  run_jobs(jobs[1:1]);

  // QUERY BEAT
  job = make_job("query unanswered", 8, 1, 64, 2, 32);
  layout_job(job);
  add_fault(job, job.d.query_base + 64 * 5, 64, FaultUnanswered);
  jobs = '{job, make_job("clean after query timeout", 8, 1, 64, 2, 32)};
  run_jobs(jobs[0:0]);
  expect_drained("a query timeout");
  run_jobs(jobs[1:1]);

  // DESCRIPTOR BEAT
  // A timed-out descriptor read ends its own job as DESC_READ_ERROR with
  // detail 4, and the job behind it runs.
  job = make_job("descriptor unanswered", 8, 1, 64, 2, 32);
  layout_job(job);
  add_fault(job, JobRingBase + 128 * longint'(posted % job_size()) + 64, 64, FaultUnanswered);
  jobs = '{job, make_job("clean after descriptor timeout", 8, 1, 64, 2, 32)};
  max_inflight = 2;
  run_jobs(jobs);
  expect_drained("a descriptor timeout");

  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
