// Two-entry request register for a read port that a flush empties.
module gxa_gather_skid
  import gxa_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    flush,
    input  logic    in_valid,
    output logic    in_ready,
    input  rd_req_t in_req,
    output logic    out_valid,
    input  logic    out_ready,
    output rd_req_t out_req,
    output logic    empty
);

  rd_req_t spare_req;
  logic spare_valid;

  assign in_ready = !spare_valid;
  assign empty = !out_valid && !spare_valid;

  // A flush withdraws a request that the port has not taken, because the
  // port may refuse requests of a dropped slot.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (out_ready || !out_valid) out_valid <= in_valid || spare_valid;
      if (out_valid && !out_ready && in_valid && !spare_valid) spare_valid <= 1'b1;
      else if (out_ready) spare_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_ready || !out_valid) out_req <= spare_valid ? spare_req : in_req;
    if (in_valid && in_ready) spare_req <= in_req;
  end

endmodule
