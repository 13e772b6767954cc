// No read of the job's own data after it was posted.
function automatic void expect_no_reads(gxa_job job);
  foreach (u_mem.rd_log[i]) begin
    if (u_mem.rd_log[i].issue_cycle >= job.post_cycle && u_mem.rd_log[i].addr >= job.region_lo &&
        u_mem.rd_log[i].addr < job.region_hi)
      fail($sformatf(
           "job %0d (%s): read %h on port %0d after an abort before its start",
           job.seq,
           job.name,
           u_mem.rd_log[i].addr,
           u_mem.rd_log[i].port
           ));
  end
endfunction

task automatic abort_number(logic [31:0] seq, bit expect_hit, string what);
  logic [31:0] status;
  reg_write(RegAbort, seq);
  reg_read(RegStatus, status);
  expect_eq($sformatf("ABORT_HIT after an abort of %s", what), status[StatusBitAbortHit],
            expect_hit);
endtask

task automatic run_test();
  gxa_job jobs[$];
  gxa_job running;
  gxa_job waiting;
  gxa_job invalid;
  rd_cfg_t rd;

  start_test("top_abort_states");
  verbose_records = 1'b1;
  for (int p = 0; p < 2; p++) begin
    rd = rd_cfg_default();
    rd.latency_min = 40;
    rd.latency_max = 60;
    u_mem.set_read_config(p, rd);
  end
  enable_rings(4, 3);
  max_inflight = 3;

  // FETCHED, NOT STARTED
  // A long first job holds the engine while the two behind it are
  // fetched. The second is aborted before it starts and must read
  // nothing. The third fails its checks and stays DESC_INVALID although
  // it is aborted too.
  running = make_job("long running", 64, 2, 128, 8, 64);
  waiting = make_job("aborted while waiting", 8, 1, 64, 2, 32);
  invalid = make_job("invalid, aborted", 8, 1, 64, 2, 32);
  invalid.corrupt = DetailHeadDim;
  waiting.abort_after = 400;
  invalid.abort_after = 400;
  jobs = '{running, waiting, invalid, make_job("clean after", 8, 1, 64, 2, 32)};
  run_jobs(jobs);
  expect_eq("abort of the waiting job hit", waiting.abort_hit, 1);
  expect_eq("the waiting job had not started at its abort", waiting.abort_cur_seq < waiting.seq,
            1);
  expect_eq("the running job was still running at the aborts",
            running.record_cycle > waiting.post_cycle + waiting.abort_after, 1);
  expect_no_reads(waiting);

  // ABORT_HIT FOLLOWS THE LAST ABORT
  // a completed job, a number never issued, then the running job
  abort_number(running.seq, 1'b0, "a completed job");
  abort_number(32'h7fff_0000, 1'b0, "a number never issued");
  running = make_job("running, aborted", 16, 1, 128, 8, 64);
  running.abort_after = 300;
  jobs = '{running};
  run_jobs(jobs);
  expect_eq("abort of the running job hit", running.abort_hit, 1);
  abort_number(running.seq, 1'b0, "the same job after its record");

  // ABORT_HIT cleared by a miss after a hit
  running = make_job("hit then miss", 16, 1, 128, 8, 64);
  running.abort_after = 300;
  jobs = '{running};
  fork
    run_jobs(jobs);
    begin
      wait (running.abort_sent);
      abort_number(running.seq + 100, 1'b0, "a later number while a job runs");
    end
  join
  expect_eq("abort hit before the miss", running.abort_hit, 1);

  jobs = '{make_job("clean at the end", 8, 1, 128, 2, 64)};
  run_jobs(jobs);
  final_checks();
  report_accuracy(1'b1);
  finish_test();
endtask
