// Fixed-priority merge of two request streams onto one read port.
module gxa_req_arb (
    input logic clk,
    input logic rst_n,
    gxa_rd_req_if.port first,  // descriptor fetch, wins a tie
    gxa_rd_req_if.port second,
    gxa_rd_req_if.client out
);

  logic hold_q;
  logic hold_second_q;
  logic pick_second;

  // A request left waiting keeps its grant until taken, so out stays stable
  // even if the first stream raises valid meanwhile.
  assign pick_second = hold_q ? hold_second_q : !first.valid;

  assign out.valid = pick_second ? second.valid : first.valid;
  assign out.req = pick_second ? second.req : first.req;
  assign first.ready = out.ready && !pick_second;
  assign second.ready = out.ready && pick_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      hold_second_q <= 1'b0;
    end else begin
      hold_q <= out.valid && !out.ready;
      hold_second_q <= pick_second;
    end
  end

endmodule
