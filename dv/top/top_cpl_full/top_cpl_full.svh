localparam int unsigned Held = 3;  // records a ring of 4 holds
localparam int unsigned Posted = 7;

// Reads of the job's own data issued between two cycles.
function automatic int unsigned reads_between(gxa_job job, longint unsigned from,
                                              longint unsigned to);
  int unsigned count = 0;
  foreach (u_mem.rd_log[i])
  if (u_mem.rd_log[i].issue_cycle >= from && u_mem.rd_log[i].issue_cycle < to &&
      u_mem.rd_log[i].addr >= job.region_lo && u_mem.rd_log[i].addr < job.region_hi)
    count++;
  return count;
endfunction

task automatic run_test();
  gxa_job jobs[$];
  logic [31:0] value;
  longint unsigned stall_start;

  start_test("top_cpl_full");
  verbose_records = 1'b1;
  enable_rings(4, 2);

  // FULL RING
  // Software posts seven jobs and consumes nothing. Three records fill
  // the ring and no later job may start. The fourth descriptor fails its
  // checks, so its record is decided without a start and must wait with
  // CPL_FULL set.
  for (int i = 0; i < Posted; i++) begin
    gxa_job job = make_job($sformatf("job %0d", i), 8, 1, 64, 2, 16);
    if (i == Held) job.corrupt = DetailNbrCount;
    jobs.push_back(job);
    layout_job(job);
    post_job(job);
  end
  ring_doorbell();
  while (records.size() < Held) @(posedge clk);
  stall_start = cycle;
  repeat (3000) @(posedge clk);
  expect_eq("records in a ring of 4 with nothing consumed", records.size(), Held);
  reg_expect(RegCplTail, Held);
  reg_read(RegStatus, value);
  expect_eq("STATUS.BUSY while records wait", value[StatusBitBusy], 1);
  expect_eq("STATUS.CPL_FULL while records wait", value[StatusBitCplFull], 1);
  reg_read(RegCurSeq, value);
  if (value > Held) fail($sformatf("job %0d started while the ring had no room for it", value));
  for (int i = Held + 1; i < Posted; i++)
  expect_eq($sformatf("reads of job %0d while the ring was full", i), reads_between(
            jobs[i], jobs[i].post_cycle, cycle), 0);

  // SLOW SOFTWARE
  // Records are consumed one at a time with long gaps, so each new one
  // lands only after room was made.
  cpl_return_delay_max = 600;
  collect_inflight();
  reg_read(RegStatus, value);
  expect_eq("STATUS.CPL_FULL once the ring drained", value[StatusBitCplFull], 0);
  $display("stalled from cycle %0d", stall_start);

  // A second pass over the ring flips the phase bit, checked per record.
  cpl_return_delay_max = 200;
  jobs.delete();
  for (int i = 0; i < 6; i++) jobs.push_back(random_job($sformatf("second pass %0d", i), 256));
  max_inflight = 4;
  run_jobs(jobs);

  final_checks();
  report_accuracy(1'b0);
  finish_test();
endtask
