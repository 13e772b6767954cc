// Fill announcements, INT8 scale vectors and row bursts of one tile buffer half.
module gxa_gather_rows
  import gxa_pkg::*;
  import gxa_gather_pkg::*;
#(
    parameter bit ValueSide = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,
    input desc_t job_desc,
    input logic [JobSlotW-1:0] job_slot,
    input logic [MaxNeighbors-1:0] nbr_active,
    input logic [AxiAddrW-1:0] chunk_offset[MaxNeighbors],
    input logic [TokenCountW-1:0] last_tile_tokens,
    input logic [HeadTileW-1:0] head_tiles,
    input logic [HeadW:0] query_heads,  // heads with all queries issued
    gxa_fill_if.gather fill,
    input logic scale_release_valid,
    input logic [ScaleEntryW-1:0] scale_release_entry,
    output logic req_valid,
    input logic req_ready,
    output rd_req_t req,
    output logic busy
);

  // JOB SHAPE
  logic [2:0] beats_per_row;
  logic contiguous;
  logic [2:0] max_rows;
  logic int8;
  logic [AxiAddrW-1:0] row_start;
  logic [AxiAddrW-1:0] scale_start;
  logic [4:0] scale_beats;
  logic [TileCountW-1:0] total_tiles;
  rd_client_e scale_client;
  rd_client_e row_client;

  assign beats_per_row = row_beats(job_desc.kv_fmt, job_desc.head_dim);
  assign contiguous = job_desc.row_stride == {23'd0, beats_per_row, 6'd0} && beats_per_row != 3'd3;
  assign max_rows = !contiguous ? 3'd1 : beats_per_row == 3'd1 ? 3'd4 :
      beats_per_row == 3'd2 ? 3'd2 : 3'd1;
  assign int8 = job_desc.kv_fmt == KvInt8;
  assign row_start = job_desc.table_base + (ValueSide ? AxiAddrW'(job_desc.value_offset) : '0);
  assign scale_start = job_desc.table_base +
      AxiAddrW'(ValueSide ? job_desc.vscale_offset : job_desc.kscale_offset);
  assign scale_beats = 5'((job_desc.chunk_len + 9'd15) >> 4);
  assign total_tiles = TileCountW'(job_desc.pass_count) * TileCountW'(head_tiles);
  assign scale_client = ValueSide ? ClientVscale : ClientKscale;
  assign row_client = ValueSide ? ClientValue : ClientKey;

  // FILL ANNOUNCEMENTS
  // Fills run ahead of the row bursts by as much as the tile buffer takes.
  logic fill_active;
  logic [TileCountW-1:0] fill_count;
  logic [HeadTileW-1:0] fill_head_tile;

  assign fill.valid = fill_active && fill_count < total_tiles;
  assign fill.buf_sel = fill_count[0];
  assign fill.tokens = (fill_head_tile == head_tiles - 1'b1) ? last_tile_tokens :
      TokenCountW'(TileTokens);
  assign fill.slot = job_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_active <= 1'b0;
      fill_count <= '0;
      fill_head_tile <= '0;
    end else if (start) begin
      fill_active <= 1'b1;
      fill_count <= '0;
      fill_head_tile <= '0;
    end else if (fill.valid && fill.ready) begin
      fill_count <= fill_count + 1'b1;
      fill_head_tile <= (fill_head_tile == head_tiles - 1'b1) ? '0 : fill_head_tile + 1'b1;
    end else if (fill_active && fill_count == total_tiles) begin
      fill_active <= 1'b0;
    end
  end

  // NEIGHBOR WALK
  typedef struct packed {
    logic [HeadW-1:0]      head;
    logic [NeighborW-1:0]  nbr;
    logic [AxiAddrW-1:0]   row_addr;
    logic [AxiAddrW-1:0]   scale_addr;
    logic [StreamW-1:0]    token;
    logic [TileCountW-1:0] tile_base;
  } nbr_job_t;

  logic walk_active;
  logic [HeadW:0] walk_head;  // pass
  logic [4:0] walk_group_pass;  // pass within the key/value head
  logic [MaxNeighbors-1:0] walk_left;
  logic [AxiAddrW-1:0] walk_row_base;
  logic [AxiAddrW-1:0] walk_scale_base;
  logic [StreamW-1:0] walk_token;
  logic [TileCountW-1:0] walk_tile_base;
  logic [MaxNeighbors-1:0] walk_pick;
  logic [NeighborW-1:0] walk_nbr;
  logic [AxiAddrW-1:0] walk_offset;
  logic walk_push;
  logic job_in_ready;
  nbr_job_t job_in;

  assign walk_pick = walk_left & (~walk_left + 1'b1);
  always_comb begin
    walk_nbr = '0;
    walk_offset = '0;
    for (int nbr = 0; nbr < MaxNeighbors; nbr++) begin
      if (walk_pick[nbr]) begin
        walk_nbr = NeighborW'(nbr);
        walk_offset = chunk_offset[nbr];
      end
    end
  end

  assign walk_push = walk_active && job_in_ready;
  always_comb begin
    job_in.head = HeadW'(walk_head);
    job_in.nbr = walk_nbr;
    job_in.row_addr = walk_row_base + walk_offset;
    job_in.scale_addr = walk_scale_base + walk_offset;
    job_in.token = walk_token;
    job_in.tile_base = walk_tile_base;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      walk_active <= 1'b0;
      walk_head <= '0;
      walk_group_pass <= '0;
      walk_left <= '0;
      walk_row_base <= '0;
      walk_scale_base <= '0;
      walk_token <= '0;
      walk_tile_base <= '0;
    end else if (start) begin
      walk_active <= |nbr_active;
      walk_head <= '0;
      walk_group_pass <= '0;
      walk_left <= nbr_active;
      walk_row_base <= row_start;
      walk_scale_base <= scale_start;
      walk_token <= '0;
      walk_tile_base <= '0;
    end else if (walk_push) begin
      walk_left  <= walk_left & ~walk_pick;
      walk_token <= walk_token + StreamW'(job_desc.chunk_len);
      if ((walk_left & ~walk_pick) == '0) begin
        if (walk_head + 1'b1 < (HeadW + 1)'(job_desc.pass_count)) begin
          walk_head <= walk_head + 1'b1;
          walk_left <= nbr_active;
          walk_token <= '0;
          walk_tile_base <= walk_tile_base + TileCountW'(head_tiles);

          // the passes of one key/value head read the same rows and scales
          if (walk_group_pass + 5'd1 == job_desc.group_passes) begin
            walk_group_pass <= '0;
            walk_row_base <= walk_row_base + AxiAddrW'(job_desc.head_stride);
            walk_scale_base <= walk_scale_base + AxiAddrW'(job_desc.head_stride);
          end else begin
            walk_group_pass <= walk_group_pass + 5'd1;
          end
        end else begin
          walk_active <= 1'b0;
        end
      end
    end
  end

  logic job_out_valid;
  logic job_out_ready;
  logic [1:0] job_count;
  nbr_job_t job_out;

  gxa_fifo #(
      .Width($bits(nbr_job_t)),
      .Depth(2)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (walk_push),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(job_out_valid),
      .out_ready(job_out_ready),
      .out_data (job_out),
      .count    (job_count)
  );

  // SCALE ENTRIES
  logic [ScaleEntries-1:0] entry_free;
  logic [ScaleEntryW-1:0] entry_pick;
  logic entry_take;

  always_comb begin
    entry_pick = '0;
    for (int entry = ScaleEntries - 1; entry >= 0; entry--) begin
      if (entry_free[entry]) entry_pick = ScaleEntryW'(entry);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_free <= '1;
    end else begin
      for (int entry = 0; entry < ScaleEntries; entry++) begin
        if (entry_take && entry_pick == ScaleEntryW'(entry)) entry_free[entry] <= 1'b0;
        else if (scale_release_valid && scale_release_entry == ScaleEntryW'(entry)) begin
          entry_free[entry] <= 1'b1;
        end
      end
    end
  end

  // BURSTS
  logic cur_valid;
  logic cur_scale;  // scale vector still to issue
  logic [HeadW-1:0] cur_head;
  logic [NeighborW-1:0] cur_nbr;
  logic [AxiAddrW-1:0] cur_row_addr;
  logic [AxiAddrW-1:0] cur_scale_addr;
  logic [StreamW-1:0] cur_token;
  logic [TileCountW-1:0] cur_tile_base;
  logic [8:0] cur_row;
  logic [4:0] cur_scale_left;
  logic [3:0] cur_scale_beat;
  logic [ScaleEntryW-1:0] cur_entry;

  // scale burst
  logic [6:0] scale_to_page;
  logic [2:0] scale_burst;
  logic [ScaleEntryW-1:0] scale_entry;
  logic scale_ok;

  assign scale_to_page = 7'd64 - {1'b0, cur_scale_addr[11:6]};
  always_comb begin
    scale_burst = 3'd4;
    if (cur_scale_left < 5'(scale_burst)) scale_burst = 3'(cur_scale_left);
    if (scale_to_page < 7'(scale_burst)) scale_burst = 3'(scale_to_page);
  end
  assign scale_entry = (cur_scale_beat == '0) ? entry_pick : cur_entry;
  assign scale_ok = cur_scale_beat != '0 || |entry_free;

  // row burst
  logic [TileCountW-1:0] row_tile;
  logic [TokenW-1:0] row_position;
  logic [8:0] rows_in_chunk;
  logic [TokenW:0] rows_in_tile;
  logic [6:0] rows_to_page;
  logic [2:0] row_burst;
  logic [4:0] row_burst_beats;
  logic row_ok;
  logic row_last;

  assign row_tile = cur_tile_base + TileCountW'(cur_token >> TokenW);
  assign row_position = cur_token[TokenW-1:0];
  assign rows_in_chunk = job_desc.chunk_len - cur_row;
  assign rows_in_tile = (TokenW + 1)'(TileTokens) - (TokenW + 1)'(row_position);
  assign rows_to_page = beats_per_row == 3'd1 ? 7'd64 - {1'b0, cur_row_addr[11:6]} :
      7'd32 - {2'b0, cur_row_addr[11:7]};
  always_comb begin
    row_burst = max_rows;
    if (rows_in_chunk < 9'(row_burst)) row_burst = 3'(rows_in_chunk);
    if (rows_in_tile < (TokenW + 1)'(row_burst)) row_burst = 3'(rows_in_tile);
    if (contiguous && rows_to_page < 7'(row_burst)) row_burst = 3'(rows_to_page);
  end
  assign row_burst_beats = 5'(row_burst) * 5'(beats_per_row);
  // A fill into a buffer that still holds tile t-2 lands only after the score
  // array has taken t-2, which needs the queries of its head. Port beats are
  // delivered in issue order, so the rows of tile t must not leave before those
  // query bursts, or the query beats would wait behind rows that cannot land.
  logic [StreamW-1:0] tile_in_head;
  logic [  HeadW+1:0] heads_needed;  // head of tile t-2, plus one

  assign tile_in_head = cur_token >> TokenW;
  always_comb begin
    if (tile_in_head >= StreamW'(2)) heads_needed = (HeadW + 2)'(cur_head) + 1'b1;
    else if (head_tiles >= HeadTileW'(2)) heads_needed = (HeadW + 2)'(cur_head);
    else if (cur_head != '0) heads_needed = (HeadW + 2)'(cur_head) - 1'b1;
    else heads_needed = '0;
  end

  assign row_ok = fill_count > row_tile &&
      (job_desc.mode != ModeAttention || (HeadW + 2)'(query_heads) >= heads_needed);
  assign row_last = rows_in_chunk == 9'(row_burst);

  assign req_valid = cur_valid && (cur_scale ? scale_ok : row_ok);
  assign entry_take = req_valid && req_ready && cur_scale && cur_scale_beat == '0;

  always_comb begin
    req = '0;
    req.tag.slot = job_slot;
    if (cur_scale) begin
      req.addr = cur_scale_addr;
      req.len = 2'(scale_burst - 3'd1);
      req.tag.client = scale_client;
      req.tag.info[InfoScaleEntry+:ScaleEntryW] = scale_entry;
      req.tag.info[InfoScaleNbr+:5] = 5'(cur_nbr);
      req.tag.info[InfoScaleHead+:4] = 4'(cur_head);
      req.tag.info[InfoScaleBeat+:4] = cur_scale_beat;
    end else begin
      req.addr = cur_row_addr;
      req.len = 2'(row_burst_beats - 5'd1);
      req.tag.client = row_client;
      req.tag.info[InfoRowBuf] = row_tile[0];
      req.tag.info[InfoRowToken+:6] = 6'(row_position);
      req.tag.info[InfoRowNbr+:5] = 5'(cur_nbr);
      req.tag.info[InfoRowScale+:ScaleEntryW] = cur_entry;
      req.tag.info[InfoRowChunkRow+:8] = cur_row[7:0];
    end
  end

  // the next neighbor is taken in the cycle that the last row burst leaves
  logic cur_done;
  assign cur_done = req_valid && req_ready && !cur_scale && row_last;
  assign job_out_ready = !cur_valid || cur_done;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_valid <= 1'b0;
      cur_scale <= 1'b0;
      cur_head <= '0;
      cur_nbr <= '0;
      cur_row_addr <= '0;
      cur_scale_addr <= '0;
      cur_token <= '0;
      cur_tile_base <= '0;
      cur_row <= '0;
      cur_scale_left <= '0;
      cur_scale_beat <= '0;
      cur_entry <= '0;
    end else if (job_out_valid && job_out_ready) begin
      cur_valid <= 1'b1;
      cur_scale <= int8;
      cur_head <= job_out.head;
      cur_nbr <= job_out.nbr;
      cur_row_addr <= job_out.row_addr;
      cur_scale_addr <= job_out.scale_addr;
      cur_token <= job_out.token;
      cur_tile_base <= job_out.tile_base;
      cur_row <= '0;
      cur_scale_left <= scale_beats;
      cur_scale_beat <= '0;
      cur_entry <= '0;
    end else if (cur_done) begin
      cur_valid <= 1'b0;
    end else if (req_valid && req_ready) begin
      if (cur_scale) begin
        if (cur_scale_beat == '0) cur_entry <= entry_pick;
        cur_scale_addr <= cur_scale_addr + AxiAddrW'({scale_burst, 6'd0});
        cur_scale_left <= cur_scale_left - 5'(scale_burst);
        cur_scale_beat <= cur_scale_beat + 4'(scale_burst);
        if (cur_scale_left == 5'(scale_burst)) cur_scale <= 1'b0;
      end else begin
        cur_row_addr <= cur_row_addr + (contiguous ? AxiAddrW'({row_burst_beats, 6'd0}) :
            AxiAddrW'(job_desc.row_stride));
        cur_row <= cur_row + 9'(row_burst);
        cur_token <= cur_token + StreamW'(row_burst);
      end
    end
  end

  assign busy = fill.valid || walk_active || job_count != '0 || cur_valid;

endmodule
