// Both dequant instances and the tile buffer behind flat ports.
module gxa_dequant_unit
  import gxa_pkg::*;
#(
    localparam int unsigned EntryW = $clog2(ScaleEntries)
) (
    input logic clk,
    input logic rst_n,

    // JOB BROADCAST
    input desc_t job_desc,
    input logic [JobSlotW-1:0] job_slot,
    input logic job_start,
    input logic flush,
    output logic idle,

    // KEY BEATS AND FILLS
    input logic key_beat_valid,
    output logic key_beat_ready,
    input rd_beat_t key_beat,
    input logic key_fill_valid,
    output logic key_fill_ready,
    input logic key_fill_buf,
    input logic [TokenCountW-1:0] key_fill_tokens,
    input logic [JobSlotW-1:0] key_fill_slot,
    output logic key_scale_release_valid,
    output logic [EntryW-1:0] key_scale_release_entry,
    output logic key_nonfinite_input,

    // VALUE BEATS AND FILLS
    input logic value_beat_valid,
    output logic value_beat_ready,
    input rd_beat_t value_beat,
    input logic value_fill_valid,
    output logic value_fill_ready,
    input logic value_fill_buf,
    input logic [TokenCountW-1:0] value_fill_tokens,
    input logic [JobSlotW-1:0] value_fill_slot,
    output logic value_scale_release_valid,
    output logic [EntryW-1:0] value_scale_release_entry,
    output logic value_nonfinite_input,

    // KEY ROW READER
    input logic key_rd_en,
    input logic key_rd_buf,
    input logic [TokenW-1:0] key_rd_token,
    output logic [DimLanes-1:0][15:0] key_rd_data,
    output logic key_rd_mask,
    output logic key_rd_nbr_masked,
    output logic key_rd_nonfinite,
    output logic [NeighborW-1:0] key_rd_nbr,
    output fp32_t key_rd_scale,
    input logic key_release_en,
    input logic key_release_buf,
    input logic [TokenW-1:0] key_release_token,
    output logic [1:0] key_landed,
    output logic [1:0] key_fill_gen,

    // VALUE SIDE BAND READER
    input logic value_side_rd_en,
    input logic value_side_rd_buf,
    input logic [TokenW-1:0] value_side_rd_token,
    output logic [DimLanes-1:0][15:0] value_side_rd_data,
    output logic value_side_rd_mask,
    output logic value_side_rd_nbr_masked,
    output logic value_side_rd_nonfinite,
    output logic [NeighborW-1:0] value_side_rd_nbr,
    output fp32_t value_side_rd_scale,
    input logic value_side_release_en,
    input logic value_side_release_buf,
    input logic [TokenW-1:0] value_side_release_token,
    output logic [1:0] value_side_landed,
    output logic [1:0] value_side_fill_gen,

    // VALUE ROW READER
    input logic value_rd_en,
    input logic value_rd_buf,
    input logic [TokenW-1:0] value_rd_token,
    output logic [DimLanes-1:0][15:0] value_rd_data,
    output logic value_rd_mask,
    output logic value_rd_nbr_masked,
    output logic value_rd_nonfinite,
    output logic [NeighborW-1:0] value_rd_nbr,
    output fp32_t value_rd_scale,
    input logic value_release_en,
    input logic value_release_buf,
    input logic [TokenW-1:0] value_release_token,
    output logic [1:0] value_landed,
    output logic [1:0] value_fill_gen
);

  gxa_rd_beat_if key_beat_if ();
  gxa_rd_beat_if value_beat_if ();
  gxa_fill_if key_fill_if ();
  gxa_fill_if value_fill_if ();
  gxa_tile_wr_if key_wr_if ();
  gxa_tile_wr_if value_wr_if ();
  gxa_tile_rd_if key_rd_if ();
  gxa_tile_rd_if value_side_rd_if ();
  gxa_tile_rd_if value_rd_if ();
  logic key_idle;
  logic value_idle;

  // PORT MAPPING
  assign key_beat_if.valid = key_beat_valid;
  assign key_beat_if.beat = key_beat;
  assign key_beat_ready = key_beat_if.ready;
  assign key_fill_if.valid = key_fill_valid;
  assign key_fill_if.buf_sel = key_fill_buf;
  assign key_fill_if.tokens = key_fill_tokens;
  assign key_fill_if.slot = key_fill_slot;
  assign key_fill_ready = key_fill_if.ready;

  assign value_beat_if.valid = value_beat_valid;
  assign value_beat_if.beat = value_beat;
  assign value_beat_ready = value_beat_if.ready;
  assign value_fill_if.valid = value_fill_valid;
  assign value_fill_if.buf_sel = value_fill_buf;
  assign value_fill_if.tokens = value_fill_tokens;
  assign value_fill_if.slot = value_fill_slot;
  assign value_fill_ready = value_fill_if.ready;

  assign key_rd_if.rd_en = key_rd_en;
  assign key_rd_if.rd_buf = key_rd_buf;
  assign key_rd_if.rd_token = key_rd_token;
  assign key_rd_data = key_rd_if.rd_data;
  assign key_rd_mask = key_rd_if.rd_mask;
  assign key_rd_nbr_masked = key_rd_if.rd_nbr_masked;
  assign key_rd_nonfinite = key_rd_if.rd_nonfinite;
  assign key_rd_nbr = key_rd_if.rd_nbr;
  assign key_rd_scale = key_rd_if.rd_scale;
  assign key_rd_if.release_en = key_release_en;
  assign key_rd_if.release_buf = key_release_buf;
  assign key_rd_if.release_token = key_release_token;
  assign key_landed = key_rd_if.landed;
  assign key_fill_gen = key_rd_if.fill_gen;

  assign value_side_rd_if.rd_en = value_side_rd_en;
  assign value_side_rd_if.rd_buf = value_side_rd_buf;
  assign value_side_rd_if.rd_token = value_side_rd_token;
  assign value_side_rd_data = value_side_rd_if.rd_data;
  assign value_side_rd_mask = value_side_rd_if.rd_mask;
  assign value_side_rd_nbr_masked = value_side_rd_if.rd_nbr_masked;
  assign value_side_rd_nonfinite = value_side_rd_if.rd_nonfinite;
  assign value_side_rd_nbr = value_side_rd_if.rd_nbr;
  assign value_side_rd_scale = value_side_rd_if.rd_scale;
  assign value_side_rd_if.release_en = value_side_release_en;
  assign value_side_rd_if.release_buf = value_side_release_buf;
  assign value_side_rd_if.release_token = value_side_release_token;
  assign value_side_landed = value_side_rd_if.landed;
  assign value_side_fill_gen = value_side_rd_if.fill_gen;

  assign value_rd_if.rd_en = value_rd_en;
  assign value_rd_if.rd_buf = value_rd_buf;
  assign value_rd_if.rd_token = value_rd_token;
  assign value_rd_data = value_rd_if.rd_data;
  assign value_rd_mask = value_rd_if.rd_mask;
  assign value_rd_nbr_masked = value_rd_if.rd_nbr_masked;
  assign value_rd_nonfinite = value_rd_if.rd_nonfinite;
  assign value_rd_nbr = value_rd_if.rd_nbr;
  assign value_rd_scale = value_rd_if.rd_scale;
  assign value_rd_if.release_en = value_release_en;
  assign value_rd_if.release_buf = value_release_buf;
  assign value_rd_if.release_token = value_release_token;
  assign value_landed = value_rd_if.landed;
  assign value_fill_gen = value_rd_if.fill_gen;

  // KEY DEQUANT
  gxa_dequant #(
      .IsValue(1'b0)
  ) u_key_dequant (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           (job_desc),
      .job_slot           (job_slot),
      .job_start          (job_start),
      .flush              (flush),
      .idle               (key_idle),
      .beat_in            (key_beat_if),
      .tile_wr            (key_wr_if),
      .scale_release_valid(key_scale_release_valid),
      .scale_release_entry(key_scale_release_entry),
      .nonfinite_input    (key_nonfinite_input)
  );

  // VALUE DEQUANT
  gxa_dequant #(
      .IsValue(1'b1)
  ) u_value_dequant (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           (job_desc),
      .job_slot           (job_slot),
      .job_start          (job_start),
      .flush              (flush),
      .idle               (value_idle),
      .beat_in            (value_beat_if),
      .tile_wr            (value_wr_if),
      .scale_release_valid(value_scale_release_valid),
      .scale_release_entry(value_scale_release_entry),
      .nonfinite_input    (value_nonfinite_input)
  );

  // TILE BUFFER
  gxa_tile_buf u_tile_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .fill_key     (key_fill_if),
      .fill_value   (value_fill_if),
      .wr_key       (key_wr_if),
      .wr_value     (value_wr_if),
      .rd_key       (key_rd_if),
      .rd_value_side(value_side_rd_if),
      .rd_value     (value_rd_if)
  );

  assign idle = key_idle && value_idle;

endmodule
