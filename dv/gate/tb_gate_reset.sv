// Gate-level reset check: the netlist starts from X and every control output is known after reset.
module tb_gate_reset;
  timeunit 1ns; timeprecision 1ps;

  import gate_harness_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned IdleCycles = 32;
  localparam int unsigned WatchdogCycles = 200;

  logic clk;
  logic rst_n;
  logic [ControlBits-1:0] control;
  int unsigned cycle = 0;
  int unsigned unknown_bits = 0;

  gate_harness u_harness (
      .clk    (clk),
      .rst_n  (rst_n),
      .control(control)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // CHECKS
  task automatic check_known(input string when);
    for (int unsigned bit_index = 0; bit_index < ControlBits; bit_index++) begin
      if ($isunknown(control[bit_index])) begin
        if (unknown_bits < 20) $display("X on %s %s", ControlNames[bit_index], when);
        unknown_bits++;
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.5;
    check_known("at the end of reset");

    rst_n = 1'b1;
    for (int unsigned step = 0; step < IdleCycles; step++) begin
      @(posedge clk);
      #0.5;
      check_known($sformatf("%0d cycles after reset", step + 1));
    end

    if (unknown_bits == 0) begin
      $display("%0d control outputs known through reset and %0d idle cycles", ControlBits,
               IdleCycles);
      $display("TEST PASSED");
    end else begin
      $error("%0d unknown control output samples", unknown_bits);
    end
    $finish;
  end

endmodule
