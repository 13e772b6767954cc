// Fill, write, release and landing rules of each tile buffer half, bound into gxa_tile_half.
module gxa_tile_buf_chk
  import gxa_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    flush,
    input logic                                    fill_valid,
    input logic                                    fill_ready,
    input logic [TokenCountW-1:0]                  fill_tokens,
    input logic                                    wr_valid,
    input logic                                    wr_take,
    input logic                                    wr_buf,
    input logic [     TokenW-1:0]                  wr_token,
    input logic                                    wr_side,
    input logic                                    wr_data,
    input logic                                    wr_to_pending,
    input logic                                    wr_target_ok,
    input logic                                    rd_en,
    input logic                                    rd_buf,
    input logic                                    release_en,
    input logic                                    release_buf,
    input logic [     TokenW-1:0]                  release_token,
    input logic [            1:0]                  cur_valid,
    input logic [            1:0][TokenCountW-1:0] cur_tokens,
    input logic [            1:0][TokenCountW-1:0] cur_written,
    input logic [            1:0][TokenCountW-1:0] cur_released,
    input logic [            1:0][ TileTokens-1:0] cur_live,
    input logic [            1:0]                  landed
);

  // FILLS
  // A flush clears the half at the end of its cycle, so an attempt that starts
  // in the flush cycle has nothing to hold in the next. The antecedents below
  // leave that cycle out, because disable iff does not cover such an attempt
  // in every simulator.
  a_fill_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> fill_tokens != '0 && fill_tokens <= TokenCountW'(TileTokens))
  else $error("fill token count out of range");

  a_fill_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      fill_valid && !fill_ready && !flush |=> fill_valid)
  else $error("fill announcement dropped before ready");

  // WRITES
  a_write_has_fill :
  assert property (@(posedge clk) disable iff (!rst_n || flush) wr_valid |-> wr_target_ok)
  else $error("row write without an announced fill");

  a_write_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take && wr_data |-> !(rd_en && rd_buf == wr_buf))
  else $error("row write and read of one buffer in one cycle");

  a_pending_row_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take && wr_to_pending |-> !cur_live[wr_buf][wr_token])
  else $error("pending fill wrote a row the current fill still holds");

  a_side_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take && wr_side && !wr_to_pending |-> !cur_live[wr_buf][wr_token])
  else $error("side band of a row written twice");

  // RELEASE AND LANDING
  a_release_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_en |-> landed[release_buf] && cur_live[release_buf][release_token])
  else $error("release of a row that the current fill does not hold");

  for (genvar b = 0; b < 2; b++) begin : g_buf
    a_landed_holds :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        landed[b] && !(release_en && release_buf == 1'(b)) && !flush |=> landed[b])
    else $error("landed dropped without a release");

    a_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        cur_released[b] <= cur_written[b] && cur_written[b] <= cur_tokens[b])
    else $error("fill counts out of order");

    a_empty_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !cur_valid[b] |-> cur_live[b] == '0)
    else $error("live rows in an empty buffer");
  end

  a_landed_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(landed) && !$isunknown(wr_take))
  else $error("landed or write handshake unknown");

endmodule

bind gxa_tile_half gxa_tile_buf_chk u_tile_buf_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .fill_valid   (fill.valid),
    .fill_ready   (fill.ready),
    .fill_tokens  (fill.tokens),
    .wr_valid     (wr.valid),
    .wr_take      (wr_take),
    .wr_buf       (wr.buf_sel),
    .wr_token     (wr.token),
    .wr_side      (wr.side_write),
    .wr_data      (wr.data_write || wr.upper_write),
    .wr_to_pending(wr_to_pending),
    .wr_target_ok (wr_target_ok),
    .rd_en        (rd.rd_en),
    .rd_buf       (rd.rd_buf),
    .release_en   (rd.release_en),
    .release_buf  (rd.release_buf),
    .release_token(rd.release_token),
    .cur_valid    (cur_valid),
    .cur_tokens   (cur_tokens),
    .cur_written  (cur_written),
    .cur_released (cur_released),
    .cur_live     (cur_live),
    .landed       (landed)
);
