// Beat order, tile write handshake and NaN policy of gxa_dequant, bound into every instance.
module gxa_dequant_chk
  import gxa_pkg::*;
#(
    parameter bit IsValue = 1'b0,
    parameter int unsigned PayloadW = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      beat_valid,
    input rd_client_e                beat_client,
    input logic                      take_row,
    input logic       [         1:0] beat_in_row,
    input logic       [         2:0] row_beats,
    input logic                      tile_valid,
    input logic                      tile_ready,
    input logic       [PayloadW-1:0] tile_payload,
    input logic                      side_write,
    input logic                      side_mask,
    input logic                      side_nonfinite,
    input logic                      scale_wr_en,
    input logic                      scale_rd_en,
    input logic                      scale_release_valid,
    input kv_fmt_e                   fmt,
    input logic                      nan_propagate,
    input logic                      idle
);

  localparam rd_client_e RowClient = IsValue ? ClientValue : ClientKey;
  localparam rd_client_e ScaleClient = IsValue ? ClientVscale : ClientKscale;

  // ROW BEAT ORDER
  // Every beat after a row's first continues the row taken just before it.
  logic [1:0] last_in_row;
  logic       last_row_open;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      last_row_open <= 1'b0;
      last_in_row   <= '0;
    end else if (take_row) begin
      last_row_open <= 3'(beat_in_row) != row_beats - 3'd1;
      last_in_row   <= beat_in_row;
    end
  end

  a_row_continues :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      take_row && beat_in_row != '0 |-> last_row_open && beat_in_row == last_in_row + 2'd1)
  else $error("row beat out of order");

  a_row_not_cut :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      take_row && beat_in_row == '0 |-> !last_row_open)
  else $error("row started before the previous row ended");

  a_client_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_client inside {RowClient, ScaleClient})
  else $error("beat of another client reached the dequant");

  // TILE WRITE HANDSHAKE
  // The flush cycle is left out of the antecedents: stage B is cleared at its
  // end.
  a_tile_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      tile_valid && !tile_ready && !flush |=> tile_valid)
  else $error("tile write dropped before ready");

  a_tile_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      tile_valid && !tile_ready && !flush |=> $stable(
      tile_payload
  ))
  else $error("tile write changed while stalled");

  a_tile_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tile_valid) && !$isunknown(idle))
  else $error("tile write valid or idle unknown");

  // SCALE BUFFER AND FLAGS
  a_scale_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(scale_wr_en && scale_rd_en))
  else $error("scale buffer read and write in one cycle");

  a_release_int8 :
  assert property (@(posedge clk) disable iff (!rst_n) scale_release_valid |-> fmt == KvInt8)
  else $error("scale entry released outside an INT8 job");

  a_nonfinite_policy :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && side_write && side_nonfinite |-> nan_propagate && !side_mask)
  else $error("non-finite row passed on without the NaN policy");

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> idle)
  else $error("dequant not idle after flush");

endmodule

bind gxa_dequant gxa_dequant_chk #(
    .IsValue (IsValue),
    .PayloadW(1 + TokenW + SegmentW + 3 + 2 * AxiDataW + 3 + NeighborW + 32)
) u_dequant_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .beat_valid(beat_in.valid),
    .beat_client(beat_in.beat.tag.client),
    .take_row(take_row),
    .beat_in_row(beat_in_row),
    .row_beats(cfg_row_beats),
    .tile_valid(tile_wr.valid),
    .tile_ready(tile_wr.ready),
    .tile_payload({
      tile_wr.buf_sel,
      tile_wr.token,
      tile_wr.segment,
      tile_wr.data_write,
      tile_wr.upper_write,
      tile_wr.side_write,
      tile_wr.data,
      tile_wr.upper_data,
      tile_wr.side_mask,
      tile_wr.side_nbr_masked,
      tile_wr.side_nonfinite,
      tile_wr.side_nbr,
      tile_wr.side_scale
    }),
    .side_write(tile_wr.side_write),
    .side_mask(tile_wr.side_mask),
    .side_nonfinite(tile_wr.side_nonfinite),
    .scale_wr_en(take_scale),
    .scale_rd_en(take_row && beat_in_row == '0 && cfg_fmt == KvInt8),
    .scale_release_valid(scale_release_valid),
    .fmt(cfg_fmt),
    .nan_propagate(cfg_nan_propagate),
    .idle(idle)
);
