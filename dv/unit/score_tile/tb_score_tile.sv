// Score array on the real tile buffer: partial tiles free their buffer, and a lagging value reader never exposes a stale fill.
module tb_score_tile;
  import gxa_pkg::*;

  localparam int unsigned Groups = 2;
  localparam int unsigned Tiles = 6;
  localparam int unsigned TilesPerHead = 3;
  localparam int unsigned Segments = DimLanes * 16 / AxiDataW;
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned LagCycles = 60;  // value reader delay past the next tile
  localparam int unsigned TileTokensOf[Tiles] = '{
      TileTokens,
      TileTokens,
      20,
      TileTokens,
      TileTokens,
      33
  };

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n;

  logic job_start;
  desc_t job_desc;
  logic flush;
  logic idle;
  fp32_t [MaxNeighbors-1:0] nbr_bias;
  logic [31:0] masked_rows;
  logic [15:0] masked_neighbors;
  logic [MaxHeads-1:0] no_context_mask;

  gxa_ticket_if ticket_bus ();
  gxa_query_rd_if query_bus ();
  gxa_tile_rd_if key_bus ();
  gxa_tile_rd_if value_side_bus ();
  gxa_tile_rd_if value_bus ();
  gxa_score_if score_bus ();
  gxa_fill_if fill_key ();
  gxa_fill_if fill_value ();
  gxa_tile_wr_if wr_key ();
  gxa_tile_wr_if wr_value ();

  gxa_score_array u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job_start),
      .job_desc        (job_desc),
      .flush           (flush),
      .idle            (idle),
      .nbr_bias        (nbr_bias),
      .ticket_in       (ticket_bus.sink),
      .query_rd        (query_bus.reader),
      .key_rd          (key_bus.reader),
      .value_rd        (value_side_bus.reader),
      .score_out       (score_bus.source),
      .masked_rows     (masked_rows),
      .masked_neighbors(masked_neighbors),
      .no_context_mask (no_context_mask)
  );

  gxa_tile_buf u_tile (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .fill_key     (fill_key.tile),
      .fill_value   (fill_value.tile),
      .wr_key       (wr_key.tile),
      .wr_value     (wr_value.tile),
      .rd_key       (key_bus.tile),
      .rd_value_side(value_side_bus.tile),
      .rd_value     (value_bus.tile)
  );

  // ---------------------------------------------------------------------------
  // QUERY BUFFER AND VALUE READER
  // ---------------------------------------------------------------------------
  assign query_bus.loaded = '1;

  always_ff @(posedge clk) begin
    if (query_bus.rd_en) begin
      for (int elem = 0; elem < AxiDataW / 16; elem++) query_bus.rd_data[elem*16+:16] <= 16'h3f80;
      query_bus.rd_nonfinite <= 1'b0;
    end
  end

  // The value accumulator's pass of a tile's last group releases each value
  // row after it is used; here a score beat of that group stands for it.
  assign value_bus.rd_en = 1'b0;
  assign value_bus.rd_buf = 1'b0;
  assign value_bus.rd_token = '0;

  logic lag_mode;  // value rows released by the lagging reader below
  logic lag_release_en;
  logic lag_release_buf;
  logic [TokenW-1:0] lag_release_token;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_bus.release_en <= 1'b0;
    end else if (lag_mode) begin
      value_bus.release_en <= lag_release_en;
    end else begin
      value_bus.release_en <= score_bus.valid && score_bus.ready && score_bus.token_valid &&
          score_bus.ticket.last_group;
    end
    value_bus.release_buf   <= lag_mode ? lag_release_buf : score_bus.ticket.tile_buf;
    value_bus.release_token <= lag_mode ? lag_release_token : score_bus.token;
  end

  // ---------------------------------------------------------------------------
  // FILLS AND ROW WRITES
  // ---------------------------------------------------------------------------
  task automatic announce(int tile);
    fork
      begin
        fill_key.valid   = 1'b1;
        fill_key.buf_sel = 1'(tile);
        fill_key.tokens  = TokenCountW'(TileTokensOf[tile]);
        do @(posedge clk); while (!fill_key.ready);
        #0.1;
        fill_key.valid = 1'b0;
      end
      begin
        fill_value.valid   = 1'b1;
        fill_value.buf_sel = 1'(tile);
        fill_value.tokens  = TokenCountW'(TileTokensOf[tile]);
        do @(posedge clk); while (!fill_value.ready);
        #0.1;
        fill_value.valid = 1'b0;
      end
    join
  endtask

  // One row a call: every segment, the side band with the last.
  task automatic write_key_row(int tile, int token);
    for (int segment = 0; segment < Segments; segment++) begin
      wr_key.valid = 1'b1;
      wr_key.buf_sel = 1'(tile);
      wr_key.token = TokenW'(token);
      wr_key.segment = wr_key.SegmentW'(segment);
      wr_key.data_write = 1'b1;
      for (int elem = 0; elem < AxiDataW / 16; elem++)
      wr_key.data[elem*16+:16] = {1'b0, 8'($urandom_range(128, 124)), 7'($urandom)};
      wr_key.side_write = segment == Segments - 1;
      wr_key.side_mask  = 1'b0;
      wr_key.side_nbr   = NeighborW'(tile);
      do @(posedge clk); while (!wr_key.ready);
      #0.1;
      wr_key.valid = 1'b0;
    end
  endtask

  task automatic write_value_row(int tile, int token);
    wr_value.valid = 1'b1;
    wr_value.buf_sel = 1'(tile);
    wr_value.token = TokenW'(token);
    wr_value.data_write = 1'b0;
    wr_value.side_write = 1'b1;
    wr_value.side_mask = token == 7;
    wr_value.side_nbr = NeighborW'(tile);
    do @(posedge clk); while (!wr_value.ready);
    #0.1;
    wr_value.valid = 1'b0;
  endtask

  int unsigned tiles_announced;
  int unsigned tiles_written;  // key and value rows of the tile all written

  // The dequant units write in fill order; rows of a pending fill wait in
  // the tile buffer until the current fill releases them.
  task automatic gather();
    fork
      for (int tile = 0; tile < Tiles; tile++) begin
        announce(tile);
        tiles_announced++;
      end
      for (int tile = 0; tile < Tiles; tile++) begin
        wait (tiles_announced > tile);
        for (int token = 0; token < TileTokensOf[tile]; token++) write_key_row(tile, token);
      end
      for (int tile = 0; tile < Tiles; tile++) begin
        wait (tiles_announced > tile);
        for (int token = 0; token < TileTokensOf[tile]; token++) write_value_row(tile, token);
        wait (tiles_written == tile);
        tiles_written++;
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // TICKETS AND SCORE BEATS
  // ---------------------------------------------------------------------------
  task automatic send_ticket(ticket_t ticket);
    ticket_bus.valid  = 1'b1;
    ticket_bus.ticket = ticket;
    do @(posedge clk); while (!ticket_bus.ready);
    #0.1;
    ticket_bus.valid = 1'b0;
  endtask

  task automatic sequence_tickets();
    for (int tile = 0; tile < Tiles; tile++) begin
      for (int group = 0; group < Groups; group++) begin
        ticket_t ticket;
        ticket = '0;
        ticket.head = HeadW'(tile / TilesPerHead);
        ticket.tile = TileW'(tile % TilesPerHead);
        ticket.group = GroupW'(group);
        ticket.tokens = TokenCountW'(TileTokensOf[tile]);
        ticket.first_tile = tile % TilesPerHead == 0;
        ticket.last_tile = tile % TilesPerHead == TilesPerHead - 1;
        ticket.last_group = group == Groups - 1;
        ticket.tile_buf = 1'(tile);
        send_ticket(ticket);
      end
      if (tile % TilesPerHead == TilesPerHead - 1) begin
        ticket_t ticket;
        ticket = '0;
        ticket.head = HeadW'(tile / TilesPerHead);
        ticket.drain_only = 1'b1;
        send_ticket(ticket);
      end
    end
  endtask

  int unsigned beats_seen;
  int unsigned expected_beats;
  int unsigned key_releases[Tiles];
  int unsigned release_tile[2];  // tile whose rows buffer b is releasing
  int unsigned errors;

  always @(negedge clk) score_bus.ready = $urandom_range(9, 0) != 0;

  always @(posedge clk) begin
    if (rst_n && score_bus.valid && score_bus.ready) beats_seen++;
    if (rst_n && key_bus.release_en && !lag_mode) begin
      int tile;
      tile = release_tile[key_bus.release_buf];
      key_releases[tile]++;
      if (key_releases[tile] == TileTokensOf[tile]) release_tile[key_bus.release_buf] += 2;
    end
  end

  // ---------------------------------------------------------------------------
  // LAGGING VALUE READER
  // ---------------------------------------------------------------------------
  // One query group, so the array finishes tile t+1 while the value reader
  // still holds tile t. The array must then wait for tile t+2's own value
  // fill on that buffer instead of taking tile t's side band. Tile 3 (head 1,
  // tile 0) is a neighbor masked by its INT8 value scales, counted once.
  int unsigned lag_tiles_scored;
  int unsigned lag_mask_errors;
  int unsigned lag_beats;
  int unsigned lag_expected_beats;

  function automatic bit lag_value_mask(int tile, int token);
    return token % 5 == tile % 5;
  endfunction

  always @(posedge clk) begin
    if (rst_n && lag_mode && score_bus.valid && score_bus.ready) begin
      lag_beats++;
      if (score_bus.token_valid) begin
        int tile;
        bit expected;
        tile = int'(score_bus.ticket.head) * TilesPerHead + int'(score_bus.ticket.tile);
        expected = lag_value_mask(tile, int'(score_bus.token)) || tile == 3;
        if (score_bus.mask !== expected) begin
          lag_mask_errors++;
          if (lag_mask_errors <= 5)
            $error(
                "lag: tile %0d token %0d mask %b, expected %b (stale value side band)",
                tile,
                score_bus.token,
                score_bus.mask,
                expected
            );
        end
        if (score_bus.last) lag_tiles_scored++;
      end
    end
  end

  task automatic lag_write_value_row(int tile, int token);
    wr_value.valid = 1'b1;
    wr_value.buf_sel = 1'(tile);
    wr_value.token = TokenW'(token);
    wr_value.data_write = 1'b0;
    wr_value.side_write = 1'b1;
    wr_value.side_mask = lag_value_mask(tile, token) || tile == 3;
    wr_value.side_nbr_masked = tile == 3;
    wr_value.side_nbr = NeighborW'(tile);
    do @(posedge clk); while (!wr_value.ready);
    #0.1;
    wr_value.valid = 1'b0;
    wr_value.side_nbr_masked = 1'b0;
  endtask

  task automatic lag_gather(bit attention);
    int unsigned announced;
    announced = 0;
    fork
      for (int tile = 0; tile < Tiles; tile++) begin
        if (attention) begin
          announce(tile);
        end else begin
          fill_value.valid   = 1'b1;
          fill_value.buf_sel = 1'(tile);
          fill_value.tokens  = TokenCountW'(TileTokensOf[tile]);
          do @(posedge clk); while (!fill_value.ready);
          #0.1;
          fill_value.valid = 1'b0;
        end
        announced++;
      end
      if (attention)
        for (int tile = 0; tile < Tiles; tile++) begin
          wait (announced > tile);
          for (int token = 0; token < TileTokensOf[tile]; token++) write_key_row(tile, token);
        end
      for (int tile = 0; tile < Tiles; tile++) begin
        wait (announced > tile);
        for (int token = 0; token < TileTokensOf[tile]; token++) lag_write_value_row(tile, token);
      end
    join
  endtask

  // Releases tile t's value rows only once tile t+1 has been scored, and a
  // while after that.
  task automatic lag_value_reader();
    for (int tile = 0; tile < Tiles; tile++) begin
      wait (lag_tiles_scored >= ((tile + 2 < Tiles) ? tile + 2 : Tiles));
      repeat (LagCycles) @(negedge clk);
      for (int token = 0; token < TileTokensOf[tile]; token++) begin
        lag_release_en = 1'b1;
        lag_release_buf = 1'(tile);
        lag_release_token = TokenW'(token);
        @(negedge clk);
      end
      lag_release_en = 1'b0;
    end
  endtask

  task automatic lag_tickets();
    for (int tile = 0; tile < Tiles; tile++) begin
      ticket_t ticket;
      ticket = '0;
      ticket.head = HeadW'(tile / TilesPerHead);
      ticket.tile = TileW'(tile % TilesPerHead);
      ticket.tokens = TokenCountW'(TileTokensOf[tile]);
      ticket.first_tile = tile % TilesPerHead == 0;
      ticket.last_tile = tile % TilesPerHead == TilesPerHead - 1;
      ticket.last_group = 1'b1;
      ticket.tile_buf = 1'(tile);
      send_ticket(ticket);
      if (tile % TilesPerHead == TilesPerHead - 1) begin
        ticket = '0;
        ticket.head = HeadW'(tile / TilesPerHead);
        ticket.drain_only = 1'b1;
        send_ticket(ticket);
      end
    end
  endtask

  task automatic lag_run(mode_e mode);
    string name;
    name = (mode == ModeAttention) ? "attention" : "pooled";
    disable fork;  // the previous run's watchdog
    ticket_bus.valid = 1'b0;
    fill_key.valid = 1'b0;
    fill_value.valid = 1'b0;
    wr_key.valid = 1'b0;
    wr_value.valid = 1'b0;
    rst_n = 1'b0;
    lag_mode = 1'b1;
    lag_release_en = 1'b0;
    lag_release_buf = 1'b0;
    lag_release_token = '0;
    lag_tiles_scored = 0;
    lag_mask_errors = 0;
    lag_beats = 0;
    lag_expected_beats = Tiles / TilesPerHead;
    for (int tile = 0; tile < Tiles; tile++) lag_expected_beats += TileTokensOf[tile];
    job_desc.mode = mode;
    job_desc = with_pass_shape(job_desc);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    fork
      begin
        fork
          lag_gather(mode == ModeAttention);
          lag_tickets();
          lag_value_reader();
        join
        wait (lag_beats == lag_expected_beats && idle);
        repeat (10) @(negedge clk);
      end
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $error("lag %s: watchdog, %0d of %0d score beats, %0d tiles scored", name, lag_beats,
               lag_expected_beats, lag_tiles_scored);
        errors++;
      end
    join_any
    disable fork;
    if (lag_mask_errors != 0) begin
      errors++;
      $error("lag %s: %0d score beats with a stale mask", name, lag_mask_errors);
    end
    if (masked_neighbors != 16'd1) begin
      errors++;
      $error("lag %s: %0d masked neighbors, expected 1", name, masked_neighbors);
    end
    $display("lag %s: %0d score beats, %0d with a stale mask", name, lag_beats, lag_mask_errors);
  endtask

  initial begin
    lag_mode = 1'b0;
    lag_release_en = 1'b0;
    lag_release_buf = 1'b0;
    lag_release_token = '0;
    errors = 0;
    beats_seen = 0;
    tiles_announced = 0;
    tiles_written = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    job_start = 1'b0;
    nbr_bias = '0;
    job_desc = '0;
    job_desc.mode = ModeAttention;
    job_desc.head_dim = 8'(DimLanes);
    job_desc.score_scale = Fp32One;
    job_desc = with_pass_shape(job_desc);
    ticket_bus.valid = 1'b0;
    ticket_bus.ticket = '0;
    fill_key.valid = 1'b0;
    fill_value.valid = 1'b0;
    fill_key.slot = '0;
    fill_value.slot = '0;
    wr_key.valid = 1'b0;
    wr_key.upper_write = 1'b0;
    wr_key.upper_data = '0;
    wr_key.side_nbr_masked = 1'b0;
    wr_key.side_nonfinite = 1'b0;
    wr_key.side_scale = Fp32One;
    wr_value.valid = 1'b0;
    wr_value.segment = '0;
    wr_value.data = '0;
    wr_value.upper_write = 1'b0;
    wr_value.upper_data = '0;
    wr_value.side_nbr_masked = 1'b0;
    wr_value.side_nonfinite = 1'b0;
    wr_value.side_scale = Fp32One;
    release_tile = '{0, 1};
    expected_beats = 0;
    for (int tile = 0; tile < Tiles; tile++) begin
      key_releases[tile] = 0;
      expected_beats += Groups * TileTokensOf[tile];
    end
    expected_beats += Tiles / TilesPerHead;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    fork
      begin
        fork
          gather();
          sequence_tickets();
        join
        wait (beats_seen == expected_beats && idle);
        repeat (10) @(negedge clk);
      end
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $error("watchdog: %0d cycles, %0d of %0d score beats, %0d tiles written", WatchdogCycles,
               beats_seen, expected_beats, tiles_written);
        errors++;
      end
    join_any
    for (int tile = 0; tile < Tiles; tile++) begin
      if (key_releases[tile] != TileTokensOf[tile]) begin
        errors++;
        $error("tile %0d: %0d key rows released, the fill had %0d", tile, key_releases[tile],
               TileTokensOf[tile]);
      end
    end
    if (beats_seen != expected_beats) begin
      errors++;
      $error("%0d score beats, expected %0d", beats_seen, expected_beats);
    end
    $display("tiles written %0d, score beats %0d", tiles_written, beats_seen);
    lag_run(ModeAttention);
    lag_run(ModePoolSum);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
