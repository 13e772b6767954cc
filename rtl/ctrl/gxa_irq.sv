// Interrupt status, enable and line.
module gxa_irq (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       record_done,   // a record write has its B response
    input  logic       record_error,  // with record_done: its status is not OK
    input  logic [1:0] irq_enable,
    input  logic [1:0] irq_clear,     // write-one-to-clear pulses
    output logic [1:0] irq_status,
    output logic       irq
);

  import gxa_pkg::*;

  logic [1:0] irq_set;

  assign irq_set[IrqBitCompletion] = record_done;
  assign irq_set[IrqBitError] = record_done && record_error;

  // A set in the same cycle as a clear wins.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable);

endmodule
