// Drain bound of the read port, in a module of its own so that its proof can assume the other checks.
module gxa_read_port_drain_fv
  import gxa_pkg::*;
#(
    parameter int unsigned DrainBound = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic [JobSlots-1:0] drop_slot,
    input logic [JobSlots-1:0] slot_busy
);

  logic [7:0] drain_wait[JobSlots];  // cycles a dropped slot has stayed busy

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < JobSlots; j++) drain_wait[j] <= '0;
    end else begin
      for (int j = 0; j < JobSlots; j++) begin
        drain_wait[j] <= (drop_slot[j] && slot_busy[j]) ? drain_wait[j] + 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int j = 0; j < JobSlots; j++) assert (drain_wait[j] < DrainBound);
    end
  end

endmodule
