// Key or value half of the double-buffered tile buffer, with its fills, side band and release.
module gxa_tile_half
  import gxa_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    gxa_fill_if.tile    fill,
    gxa_tile_wr_if.tile wr,
    gxa_tile_rd_if.tile rd,

    // SIDE BAND READER
    input  logic                  side_rd_en,
    input  logic                  side_rd_buf,
    input  logic  [   TokenW-1:0] side_rd_token,
    output logic                  side_rd_mask,
    output logic                  side_rd_nbr_masked,
    output logic                  side_rd_nonfinite,
    output logic  [NeighborW-1:0] side_rd_nbr,
    output fp32_t                 side_rd_scale
);

  localparam int unsigned Rows = TileTokens;
  localparam int unsigned BankWidth = 256;
  localparam int unsigned Banks = DimLanes * 16 / BankWidth;
  localparam int unsigned BanksPerSegment = AxiDataW / BankWidth;

  // ---------------------------------------------------------------------------
  // FILL STATE
  // ---------------------------------------------------------------------------
  // Each buffer holds a current fill, which readers see, and at most one
  // pending fill, whose rows are written as the current fill releases them.
  logic [1:0]                  cur_valid;
  logic [1:0][TokenCountW-1:0] cur_tokens;
  logic [1:0][TokenCountW-1:0] cur_written;  // rows with their side band
  logic [1:0][TokenCountW-1:0] cur_released;
  logic [1:0][       Rows-1:0] cur_live;  // written and not yet released
  logic [1:0]                  cur_gen;  // flips as each fill becomes current
  logic [1:0]                  pend_valid;
  logic [1:0][TokenCountW-1:0] pend_tokens;
  logic [1:0][TokenCountW-1:0] pend_written;
  logic [1:0][       Rows-1:0] pend_live;

  logic [1:0]                  landed;
  logic                        wr_to_pending;
  logic                        wr_target_ok;
  logic                        wr_row_free;
  logic                        wr_conflict;
  logic                        wr_take;
  logic                        fill_take;

  for (genvar b = 0; b < 2; b++) begin : g_landed
    assign landed[b] = cur_valid[b] && cur_written[b] == cur_tokens[b];
  end

  assign rd.landed = landed;
  assign rd.fill_gen = cur_gen;

  // A write goes to the current fill until every row of it has its side
  // band, and to the pending fill after that.
  assign wr_to_pending = landed[wr.buf_sel];
  assign wr_target_ok = wr_to_pending ? pend_valid[wr.buf_sel] : cur_valid[wr.buf_sel];
  assign wr_row_free = !wr_to_pending || !cur_live[wr.buf_sel][wr.token];

  // The macros have one port, so a row read takes every bank of its buffer
  // and a write to that buffer waits.
  assign wr_conflict = rd.rd_en && rd.rd_buf == wr.buf_sel && (wr.data_write || wr.upper_write);

  assign wr.ready = wr_target_ok && wr_row_free && !wr_conflict;
  assign wr_take = wr.valid && wr.ready;

  assign fill.ready = !pend_valid[fill.buf_sel];
  assign fill_take = fill.valid && fill.ready;

  // NEXT STATE
  logic [1:0]                  nxt_cur_valid;
  logic [1:0]                  nxt_cur_gen;
  logic [1:0][TokenCountW-1:0] nxt_cur_tokens;
  logic [1:0][TokenCountW-1:0] nxt_cur_written;
  logic [1:0][TokenCountW-1:0] nxt_cur_released;
  logic [1:0][       Rows-1:0] nxt_cur_live;
  logic [1:0]                  nxt_pend_valid;
  logic [1:0][TokenCountW-1:0] nxt_pend_tokens;
  logic [1:0][TokenCountW-1:0] nxt_pend_written;
  logic [1:0][       Rows-1:0] nxt_pend_live;

  // Every term below comes from flops or one compare of an input, so the
  // release path stays short.
  logic [1:0]                  release_hit;
  logic [1:0]                  side_hit;
  logic [1:0]                  fill_hit;
  logic [1:0]                  fill_ends;  // the last row of the current fill is released

  for (genvar b = 0; b < 2; b++) begin : g_events
    assign release_hit[b] = rd.release_en && rd.release_buf == 1'(b);
    assign side_hit[b] = wr_take && wr.side_write && wr.buf_sel == 1'(b);
    assign fill_hit[b] = fill_take && fill.buf_sel == 1'(b);
    assign fill_ends[b] = release_hit[b] && cur_released[b] + 1'b1 == cur_tokens[b];
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [Rows-1:0] side_row;
      logic [Rows-1:0] release_row;
      logic [Rows-1:0] cur_live_next;
      logic [Rows-1:0] pend_live_next;
      logic [TokenCountW-1:0] pend_written_next;

      side_row = side_hit[b] ? Rows'(1) << wr.token : '0;
      release_row = release_hit[b] ? Rows'(1) << rd.release_token : '0;
      cur_live_next = (cur_live[b] | (landed[b] ? '0 : side_row)) & ~release_row;
      pend_live_next = pend_live[b] | (landed[b] ? side_row : '0);
      pend_written_next = pend_written[b] + TokenCountW'(side_hit[b] && landed[b]);

      // CURRENT AND PENDING FILL
      if (fill_ends[b]) begin
        nxt_cur_valid[b] = pend_valid[b];
        nxt_cur_tokens[b] = pend_tokens[b];
        nxt_cur_written[b] = pend_written_next;
        nxt_cur_released[b] = '0;
        nxt_cur_live[b] = pend_live_next;
        nxt_pend_valid[b] = 1'b0;
        nxt_pend_tokens[b] = pend_tokens[b];
        nxt_pend_written[b] = '0;
        nxt_pend_live[b] = '0;
      end else begin
        nxt_cur_valid[b] = cur_valid[b];
        nxt_cur_tokens[b] = cur_tokens[b];
        nxt_cur_written[b] = cur_written[b] + TokenCountW'(side_hit[b] && !landed[b]);
        nxt_cur_released[b] = cur_released[b] + TokenCountW'(release_hit[b]);
        nxt_cur_live[b] = cur_live_next;
        nxt_pend_valid[b] = pend_valid[b];
        nxt_pend_tokens[b] = pend_tokens[b];
        nxt_pend_written[b] = pend_written_next;
        nxt_pend_live[b] = pend_live_next;
      end

      nxt_cur_gen[b] = cur_gen[b] ^ (fill_ends[b] && pend_valid[b]);

      // ANNOUNCEMENT
      // A fill is taken only while the buffer has no pending fill, so it
      // becomes current when the buffer is or is becoming empty.
      if (fill_hit[b]) begin
        if (!cur_valid[b] || fill_ends[b]) begin
          nxt_cur_gen[b] = !cur_gen[b];
          nxt_cur_valid[b] = 1'b1;
          nxt_cur_tokens[b] = fill.tokens;
          nxt_cur_written[b] = '0;
          nxt_cur_released[b] = '0;
        end else begin
          nxt_pend_valid[b] = 1'b1;
          nxt_pend_tokens[b] = fill.tokens;
          nxt_pend_written[b] = '0;
          nxt_pend_live[b] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_valid <= '0;
      cur_gen <= '0;
      cur_tokens <= '0;
      cur_written <= '0;
      cur_released <= '0;
      cur_live <= '0;
      pend_valid <= '0;
      pend_tokens <= '0;
      pend_written <= '0;
      pend_live <= '0;
    end else begin
      cur_valid <= nxt_cur_valid;
      cur_gen <= nxt_cur_gen;
      cur_tokens <= nxt_cur_tokens;
      cur_written <= nxt_cur_written;
      cur_released <= nxt_cur_released;
      cur_live <= nxt_cur_live;
      pend_valid <= nxt_pend_valid;
      pend_tokens <= nxt_pend_tokens;
      pend_written <= nxt_pend_written;
      pend_live <= nxt_pend_live;
    end
  end

  // ---------------------------------------------------------------------------
  // SIDE BAND
  // ---------------------------------------------------------------------------
  logic  [1:0][Rows-1:0]                side_mask;
  logic  [1:0][Rows-1:0]                side_nbr_masked;
  logic  [1:0][Rows-1:0]                side_nonfinite;
  logic  [1:0][Rows-1:0][NeighborW-1:0] side_nbr;
  fp32_t [1:0][Rows-1:0]                side_scale;

  always_ff @(posedge clk) begin
    if (wr_take && wr.side_write) begin
      side_mask[wr.buf_sel][wr.token] <= wr.side_mask;
      side_nbr_masked[wr.buf_sel][wr.token] <= wr.side_nbr_masked;
      side_nonfinite[wr.buf_sel][wr.token] <= wr.side_nonfinite;
      side_nbr[wr.buf_sel][wr.token] <= wr.side_nbr;
      side_scale[wr.buf_sel][wr.token] <= wr.side_scale;
    end
  end

  // Rows at or above the fill's token count are padding and read as masked,
  // whatever their flops hold.
  function automatic logic is_padding(logic [TokenCountW-1:0] tokens, logic [TokenW-1:0] token);
    return TokenCountW'(token) >= tokens;
  endfunction

  always_ff @(posedge clk) begin
    if (rd.rd_en) begin
      if (is_padding(cur_tokens[rd.rd_buf], rd.rd_token)) begin
        rd.rd_mask <= 1'b1;
        rd.rd_nbr_masked <= 1'b0;
        rd.rd_nonfinite <= 1'b0;
        rd.rd_nbr <= '0;
        rd.rd_scale <= Fp32One;
      end else begin
        rd.rd_mask <= side_mask[rd.rd_buf][rd.rd_token];
        rd.rd_nbr_masked <= side_nbr_masked[rd.rd_buf][rd.rd_token];
        rd.rd_nonfinite <= side_nonfinite[rd.rd_buf][rd.rd_token];
        rd.rd_nbr <= side_nbr[rd.rd_buf][rd.rd_token];
        rd.rd_scale <= side_scale[rd.rd_buf][rd.rd_token];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (side_rd_en) begin
      if (is_padding(cur_tokens[side_rd_buf], side_rd_token)) begin
        side_rd_mask <= 1'b1;
        side_rd_nbr_masked <= 1'b0;
        side_rd_nonfinite <= 1'b0;
        side_rd_nbr <= '0;
        side_rd_scale <= Fp32One;
      end else begin
        side_rd_mask <= side_mask[side_rd_buf][side_rd_token];
        side_rd_nbr_masked <= side_nbr_masked[side_rd_buf][side_rd_token];
        side_rd_nonfinite <= side_nonfinite[side_rd_buf][side_rd_token];
        side_rd_nbr <= side_nbr[side_rd_buf][side_rd_token];
        side_rd_scale <= side_scale[side_rd_buf][side_rd_token];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ROW DATA
  // ---------------------------------------------------------------------------
  logic [1:0][Banks-1:0][BankWidth-1:0] bank_rdata;
  logic                                 rd_buf_q;

  for (genvar b = 0; b < 2; b++) begin : g_buf
    for (genvar k = 0; k < Banks; k++) begin : g_bank
      localparam int unsigned Segment = k / BanksPerSegment;
      localparam int unsigned Part = k % BanksPerSegment;
      logic read_hit;
      logic lower_hit;
      logic upper_hit;
      logic write_hit;

      assign read_hit  = rd.rd_en && rd.rd_buf == 1'(b);
      assign lower_hit = wr.data_write && 32'(wr.segment) == Segment;
      assign upper_hit = wr.upper_write && 32'(wr.segment) + 1 == Segment;
      assign write_hit = wr_take && wr.buf_sel == 1'(b) && (lower_hit || upper_hit);

      gxa_ram_1rw #(
          .Depth(Rows),
          .Width(BankWidth)
      ) u_ram (
          .clk(clk),
          .en(read_hit || write_hit),
          .we(write_hit),
          .addr(write_hit ? wr.token : rd.rd_token),
          .wdata(upper_hit ? wr.upper_data[Part*BankWidth+:BankWidth] :
                             wr.data[Part*BankWidth+:BankWidth]),
          .rdata(bank_rdata[b][k])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (rd.rd_en) rd_buf_q <= rd.rd_buf;
  end

  assign rd.rd_data = bank_rdata[rd_buf_q];

  if (rd.ReadLatency != 1) begin : g_latency_check
    $error("gxa_tile_half reads in one cycle");
  end

  logic unused_bits;
  assign unused_bits = ^fill.slot;

endmodule
