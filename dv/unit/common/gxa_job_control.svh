// Included at the top of the module of a testbench whose engine has job_start,
// job_desc, job_slot, flush and idle, after its WatchdogCycles. The testbench
// supplies clear_models, which empties its models of an ended job.

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  logic job_start;
  desc_t job_desc;
  logic [JobSlotW-1:0] job_slot;
  logic flush;
  logic idle;

  int errors = 0;
  bit chained;  // the previous job's last beat was just taken, or reset just ended
  bit ended;  // a flush or reset ended the job and no job_start came since

  localparam int unsigned FlushIdleCycles = 4;

  // engine inputs at time zero, in reset
  task automatic init_job_inputs();
    rst_n = 1'b0;
    job_start = 1'b0;
    flush = 1'b0;
    job_desc = '0;
    job_slot = '0;
  endtask

  // one cycle of job_start, which must find the engine idle
  task automatic pulse_job_start();
    if (!chained) @(posedge clk);
    chained = 0;
    job_start <= 1'b1;
    #0.5;
    if (!idle) begin
      errors++;
      $error("not idle in the job_start cycle");
    end
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  // Ends the running job by a flush pulse or by a reset of three cycles. The
  // job after it must start clean.
  task automatic end_job(string name, bit by_reset, bit reached, int start_errors);
    int cycles;
    if (!reached) begin
      errors++;
      $error("%s: the job ended before the flush point", name);
    end
    if (by_reset) begin
      rst_n <= 1'b0;
      @(posedge clk);
      ended <= 1'b1;
      repeat (2) @(posedge clk);
      clear_models();
      rst_n <= 1'b1;
      chained = 1;  // the next job_start comes in the first cycle after reset
      $display("%s: reset released, %s", name, errors == start_errors ? "ok" : "FAILED");
    end else begin
      flush <= 1'b1;
      @(posedge clk);
      flush <= 1'b0;
      ended <= 1'b1;
      cycles = 0;
      #0.5;
      while (!idle && cycles <= FlushIdleCycles) begin
        @(posedge clk);
        #0.5;
        cycles++;
      end
      if (!idle) begin
        errors++;
        $error("%s: not idle %0d cycles after the flush", name, cycles);
      end
      clear_models();
      repeat (20) @(posedge clk);
      $display("%s: idle %0d cycles after the flush cycle, %s", name, cycles,
               errors == start_errors ? "ok" : "FAILED");
    end
  endtask

  task automatic finish_test(bit any_checked);
    if (errors == 0 && any_checked) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  task automatic watchdog();
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  endtask
