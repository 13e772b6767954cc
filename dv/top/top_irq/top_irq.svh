localparam logic [31:0] Completion = 32'h1 << IrqBitCompletion;
localparam logic [31:0] Error = 32'h1 << IrqBitError;

task automatic settle();
  repeat (4) @(posedge clk);
endtask

task automatic expect_irq(logic [31:0] status, bit pin, string when);
  settle();
  reg_expect(RegIrqStatus, status);
  expect_eq($sformatf("irq %s", when), irq, pin);
endtask

// Runs one job and waits until its record has its B response.
task automatic run_one(gxa_job job);
  gxa_job jobs[$];
  jobs = '{job};
  run_jobs(jobs);
  while (records_acked != record_writes) @(posedge clk);
endtask

task automatic run_test();
  gxa_job bad;

  start_test("top_irq");
  use_irq = 1'b0;
  enable_rings(4, 3);
  reg_expect(RegIrqEnable, 0);
  expect_irq(0, 1'b0, "after enabling the rings");

  // NOTHING ENABLED
  // Status bits are set, the pin stays low.
  run_one(make_job("ok, nothing enabled", 8, 1, 64, 2, 32));
  expect_irq(Completion, 1'b0, "with IRQ_ENABLE 0");
  reg_write(RegIrqEnable, Completion);
  expect_irq(Completion, 1'b1, "once COMPLETION is enabled");
  reg_write(RegIrqStatus, Completion);
  expect_irq(0, 1'b0, "after clearing COMPLETION");

  // COMPLETION ONLY
  bad = make_job("invalid, completion enabled", 8, 1, 64, 2, 32);
  bad.corrupt = DetailChunkLen;
  run_one(bad);
  expect_irq(Completion | Error, 1'b1, "after a failing record");
  reg_write(RegIrqStatus, Completion);
  expect_irq(Error, 1'b0, "with only ERROR left and not enabled");
  reg_write(RegIrqStatus, 0);
  expect_irq(Error, 1'b0, "after writing zero");

  // ERROR ONLY
  reg_write(RegIrqEnable, Error);
  expect_irq(Error, 1'b1, "once ERROR is enabled");
  reg_write(RegIrqStatus, Error);
  expect_irq(0, 1'b0, "after clearing ERROR");
  run_one(make_job("ok, error enabled", 8, 1, 64, 2, 32));
  expect_irq(Completion, 1'b0, "after an OK record with only ERROR enabled");
  bad = make_job("no context, error enabled", 8, 1, 64, 2, 32);
  bad.table_chunks = 2;
  bad.nbr_index = '{2, 3};
  run_one(bad);
  expect_irq(Completion | Error, 1'b1, "after a failing record with ERROR enabled");

  // BYTE STROBES AND BOTH BITS
  begin
    logic [1:0] resp;
    axil_write(RegIrqStatus, Completion | Error, resp, 4'b0000);
    expect_eq("BRESP of a strobeless clear", resp, RespOkay);
    expect_irq(Completion | Error, 1'b1, "after a write with no strobes");
  end
  reg_write(RegIrqEnable, Completion | Error);
  reg_write(RegIrqStatus, Completion | Error);
  expect_irq(0, 1'b0, "after clearing both");

  // PIN FOLLOWS EVERY RECORD
  // back-to-back jobs, cleared as they come, pin watched every cycle
  begin
    gxa_job jobs[$];
    for (int i = 0; i < 6; i++)
    jobs.push_back(make_job($sformatf("burst %0d", i), 4, 1, 32, 1, 8));
    jobs[3].corrupt = DetailOutAlign;
    use_irq = 1'b1;
    irq_completion_seen = 1'b0;
    irq_error_seen = 1'b0;
    run_jobs(jobs);
  end

  final_checks();
  finish_test();
endtask
