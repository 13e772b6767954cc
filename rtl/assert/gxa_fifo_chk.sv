// Occupancy rules of gxa_fifo, bound into every instance.
module gxa_fifo_chk #(
    parameter int unsigned Depth = 4,
    parameter int unsigned CountW = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic              out_valid,
    input logic              out_ready,
    input logic [CountW-1:0] count
);

  a_count_range : assert property (@(posedge clk) disable iff (!rst_n)
      count <= CountW'(Depth))
  else $error("fifo count beyond depth");

  a_full_refuses : assert property (@(posedge clk) disable iff (!rst_n)
      count == CountW'(Depth) |-> !in_ready)
  else $error("fifo full but ready");

  a_empty_idle : assert property (@(posedge clk) disable iff (!rst_n)
      count == '0 |-> !out_valid)
  else $error("fifo empty but valid");

  a_count_step : assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> count == $past(count) + CountW'($past(in_valid && in_ready))
                        - CountW'($past(out_valid && out_ready)))
  else $error("fifo count step wrong");

endmodule

bind gxa_fifo gxa_fifo_chk #(
    .Depth (Depth),
    .CountW(CountW)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
