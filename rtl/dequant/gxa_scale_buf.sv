// INT8 scale vectors of one read port, with a bad flag per vector.
module gxa_scale_buf
  import gxa_pkg::*;
#(
    localparam int unsigned EntryW = $clog2(ScaleEntries),
    localparam int unsigned LaneCount = BeatBytes / 4,  // FP32 scales a beat
    localparam int unsigned VectorBeats = (MaxChunkLen + LaneCount - 1) / LaneCount
) (
    input logic clk,
    input logic rst_n,

    // VECTOR BEAT WRITE
    input logic                wr_en,
    input logic [  EntryW-1:0] wr_entry,
    input logic [         3:0] wr_beat,   // beat of the vector
    input logic [AxiDataW-1:0] wr_data,
    input logic                wr_error,  // error response or poison
    input logic [         8:0] chunk_len,

    // ROW SCALE READ
    input  logic               rd_en,
    input  logic  [EntryW-1:0] rd_entry,
    input  logic  [       7:0] rd_row,    // chunk row
    output fp32_t              rd_scale,  // one cycle after rd_en

    output logic [ScaleEntries-1:0] entry_bad
);

  localparam int unsigned Depth = ScaleEntries * VectorBeats;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned BeatW = (VectorBeats > 1) ? $clog2(VectorBeats) : 1;
  localparam int unsigned LaneW = $clog2(LaneCount);

  logic [AddrW-1:0] wr_addr;
  logic [AddrW-1:0] rd_addr;
  logic [AxiDataW-1:0] ram_rdata;
  logic [LaneW-1:0] rd_lane_q;

  // ADDRESSING
  if (VectorBeats > 1) begin : g_multi_beat
    assign wr_addr = {wr_entry, wr_beat[BeatW-1:0]};
    assign rd_addr = {rd_entry, rd_row[LaneW+:BeatW]};
  end else begin : g_one_beat
    assign wr_addr = wr_entry;
    assign rd_addr = rd_entry;
  end

  // Both requests come from one in-order beat stream, so they never meet.
  gxa_ram_1rw #(
      .Depth(Depth),
      .Width(AxiDataW)
  ) u_ram (
      .clk  (clk),
      .en   (wr_en || rd_en),
      .we   (wr_en),
      .addr (wr_en ? wr_addr : rd_addr),
      .wdata(wr_data),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (rd_en) rd_lane_q <= rd_row[LaneW-1:0];
  end

  assign rd_scale = ram_rdata[rd_lane_q*32+:32];

  // VECTOR CHECK
  logic                check_valid;
  logic [  EntryW-1:0] check_entry;
  logic [         3:0] check_beat;
  logic [AxiDataW-1:0] check_data;
  logic                check_error;
  logic                check_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      check_entry <= wr_entry;
      check_beat  <= wr_beat;
      check_data  <= wr_data;
      check_error <= wr_error;
    end
  end

  // Lanes past the chunk length hold whatever follows the vector in memory.
  always_comb begin
    check_bad = check_error;
    for (int lane = 0; lane < LaneCount; lane++) begin
      logic [12:0] row;
      fp32_t value;
      row   = 13'({check_beat, LaneW'(lane)});
      value = check_data[lane*32+:32];
      if (row < 13'(chunk_len) && (!fp32_is_finite(value) || value[30:0] == '0)) begin
        check_bad = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_bad <= '0;
    end else if (check_valid) begin
      if (check_beat == '0) entry_bad[check_entry] <= check_bad;
      else if (check_bad) entry_bad[check_entry] <= 1'b1;
    end
  end

  // upper row and beat bits are spare when the vector is short
  logic unused_bits;
  assign unused_bits = ^{rd_row, wr_beat};

endmodule
