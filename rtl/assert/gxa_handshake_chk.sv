// Valid/ready rules of one channel: valid holds until taken and the payload stays still.
module gxa_handshake_chk #(
    parameter int unsigned Width = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush = 1'b0,  // channel dropped at the end of this cycle
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] payload
);

  // An attempt that starts in a flush cycle is left out, since the channel
  // may be empty in the next. A flush-gated rst_n alone does not disable it.
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready && !flush |=> valid)
  else $error("valid dropped before ready");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready && !flush |=> $stable(
      payload
  ))
  else $error("payload changed while stalled");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("valid unknown");

endmodule
