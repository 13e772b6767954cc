// Double-buffered key and value tile buffer between the dequant units and the compute arrays.
module gxa_tile_buf
  import gxa_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    gxa_fill_if.tile fill_key,
    gxa_fill_if.tile fill_value,

    gxa_tile_wr_if.tile wr_key,
    gxa_tile_wr_if.tile wr_value,

    gxa_tile_rd_if.tile rd_key,  // key rows, score array
    gxa_tile_rd_if.tile rd_value_side,  // value side band, score array
    gxa_tile_rd_if.tile rd_value  // value rows, value accumulator
);

  logic key_side_unused_mask;
  logic key_side_unused_nbr_masked;
  logic key_side_unused_nonfinite;
  logic [NeighborW-1:0] key_side_unused_nbr;
  fp32_t key_side_unused_scale;

  // KEY HALF
  gxa_tile_half u_key (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .fill              (fill_key),
      .wr                (wr_key),
      .rd                (rd_key),
      .side_rd_en        (1'b0),
      .side_rd_buf       (1'b0),
      .side_rd_token     ('0),
      .side_rd_mask      (key_side_unused_mask),
      .side_rd_nbr_masked(key_side_unused_nbr_masked),
      .side_rd_nonfinite (key_side_unused_nonfinite),
      .side_rd_nbr       (key_side_unused_nbr),
      .side_rd_scale     (key_side_unused_scale)
  );

  // VALUE HALF
  gxa_tile_half u_value (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .fill              (fill_value),
      .wr                (wr_value),
      .rd                (rd_value),
      .side_rd_en        (rd_value_side.rd_en),
      .side_rd_buf       (rd_value_side.rd_buf),
      .side_rd_token     (rd_value_side.rd_token),
      .side_rd_mask      (rd_value_side.rd_mask),
      .side_rd_nbr_masked(rd_value_side.rd_nbr_masked),
      .side_rd_nonfinite (rd_value_side.rd_nonfinite),
      .side_rd_nbr       (rd_value_side.rd_nbr),
      .side_rd_scale     (rd_value_side.rd_scale)
  );

  // The value accumulator releases value rows. Releases on the side band
  // port are ignored.
  assign rd_value_side.rd_data  = '0;
  assign rd_value_side.landed   = rd_value.landed;
  assign rd_value_side.fill_gen = rd_value.fill_gen;

  logic unused_bits;
  assign unused_bits = ^{
      key_side_unused_mask,
      key_side_unused_nbr_masked,
      key_side_unused_nonfinite,
      key_side_unused_nbr,
      key_side_unused_scale,
      rd_value_side.release_en,
      rd_value_side.release_buf,
      rd_value_side.release_token
  };

endmodule
