// Two-entry skid buffer that registers valid, data and ready.
module gxa_skid #(
    parameter int unsigned Width = 8,
    parameter int unsigned ResetWidth = 0  // low data bits cleared by reset
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  localparam logic [Width-1:0] ResetMask = ~({Width{1'b1}} << ResetWidth);

  logic [Width-1:0] spare_data;
  logic spare_valid;

  assign in_ready = !spare_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (out_ready || !out_valid) begin
        out_valid <= in_valid || spare_valid;
      end
      if (out_valid && !out_ready && in_valid && !spare_valid) begin
        spare_valid <= 1'b1;
      end else if (out_ready) begin
        spare_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_ready || !out_valid) begin
      out_data <= spare_valid ? spare_data : in_data;
    end
    if (in_valid && in_ready) begin
      spare_data <= in_data;
    end
    for (int index = 0; index < Width; index++) begin
      if (!rst_n && ResetMask[index]) begin
        out_data[index]   <= 1'b0;
        spare_data[index] <= 1'b0;
      end
    end
  end

endmodule
