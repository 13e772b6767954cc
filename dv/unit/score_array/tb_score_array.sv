// Score array against a real-valued model with behavioral query and tile buffers.
module tb_score_array;
  import gxa_pkg::*;
  import gxa_fp32_real_pkg::*;

  localparam int unsigned Heads = 2;
  localparam int unsigned Groups = 2;
  localparam int unsigned TilesPerHead = 3;
  localparam int unsigned WatchdogCycles = 40000;
  localparam real ScoreScale = 0.125;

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
  gxa_tile_rd_if value_bus ();
  gxa_score_if score_bus ();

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
      .value_rd        (value_bus.reader),
      .score_out       (score_bus.source),
      .masked_rows     (masked_rows),
      .masked_neighbors(masked_neighbors),
      .no_context_mask (no_context_mask)
  );

  // ---------------------------------------------------------------------------
  // BEHAVIORAL BUFFERS
  // ---------------------------------------------------------------------------
  bf16_t queries[Heads][Groups][QueryLanes][DimLanes];
  bf16_t keys[2][TileTokens][DimLanes];
  logic key_mask[2][TileTokens];
  logic key_nbr_masked[2][TileTokens];
  logic [NeighborW-1:0] row_nbr[2][TileTokens];
  fp32_t key_scale[2][TileTokens];
  logic value_mask[2][TileTokens];
  logic value_nbr_masked[2][TileTokens];
  logic [1:0] key_landed;
  logic [1:0] value_landed;
  int current_head;

  assign query_bus.loaded = '1;
  assign key_bus.landed = key_landed;
  assign value_bus.landed = value_landed;

  // The behavioral buffers always hold the fill the array waits for.
  assign key_bus.fill_gen = u_dut.key_gen_expected;
  assign value_bus.fill_gen = u_dut.value_gen_expected;

  always_ff @(posedge clk) begin
    if (query_bus.rd_en) begin
      for (int elem = 0; elem < AxiDataW / 16; elem++) begin
        query_bus.rd_data[elem*16+:16] <= queries[current_head][query_bus.rd_group][query_bus.rd_lane]
            [query_bus.rd_segment*(AxiDataW/16)+elem];
      end
      query_bus.rd_nonfinite <= 1'b0;
      for (int dim = 0; dim < int'(job_desc.head_dim); dim++) begin
        if (queries[current_head][query_bus.rd_group][query_bus.rd_lane][dim][14:7] == 8'hff)
          query_bus.rd_nonfinite <= 1'b1;
      end
    end
    if (key_bus.rd_en) begin
      for (int dim = 0; dim < DimLanes; dim++)
      key_bus.rd_data[dim] <= keys[key_bus.rd_buf][key_bus.rd_token][dim];
      key_bus.rd_mask <= key_mask[key_bus.rd_buf][key_bus.rd_token];
      key_bus.rd_nbr_masked <= key_nbr_masked[key_bus.rd_buf][key_bus.rd_token];
      key_bus.rd_nonfinite <= 1'b0;
      key_bus.rd_nbr <= row_nbr[key_bus.rd_buf][key_bus.rd_token];
      key_bus.rd_scale <= key_scale[key_bus.rd_buf][key_bus.rd_token];
    end
    if (value_bus.rd_en) begin
      value_bus.rd_data <= '0;
      value_bus.rd_mask <= value_mask[value_bus.rd_buf][value_bus.rd_token];
      value_bus.rd_nbr_masked <= value_nbr_masked[value_bus.rd_buf][value_bus.rd_token];
      value_bus.rd_nonfinite <= 1'b0;
      value_bus.rd_nbr <= row_nbr[value_bus.rd_buf][value_bus.rd_token];
      value_bus.rd_scale <= Fp32One;
    end
  end

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  function automatic real bf16_value(bf16_t x);
    real magnitude;
    int exponent;
    if (x[14:7] == 8'd0) return 0.0;
    // The exponent goes through a variable because a cast inside ** stops Verilator.
    exponent = int'(x[14:7]) - 127;
    magnitude = (1.0 + real'(x[6:0]) / 128.0) * (2.0 ** exponent);
    return x[15] ? -magnitude : magnitude;
  endfunction

  function automatic real fp32_value(fp32_t x);
    real magnitude;
    int exponent;
    if (x[30:23] == 8'd0) return 0.0;
    exponent = int'(x[30:23]) - 127;
    magnitude = (1.0 + real'(x[22:0]) / 8388608.0) * (2.0 ** exponent);
    return x[31] ? -magnitude : magnitude;
  endfunction

  typedef struct {
    ticket_t ticket;
    int token;
    bit token_valid;
    bit last;
    bit mask;
    real score[QueryLanes];
    real bound[QueryLanes];
  } beat_t;

  beat_t expected[$];
  int unsigned expected_masked_rows;
  int unsigned expected_masked_neighbors;
  logic [MaxHeads-1:0] expected_no_context;

  task automatic expect_phase(ticket_t ticket);
    beat_t beat;
    beat.ticket = ticket;
    if (ticket.drain_only || ticket.tokens == 0) begin
      beat.token = 0;
      beat.token_valid = 0;
      beat.last = 1;
      beat.mask = 1;
      expected.push_back(beat);
      return;
    end
    for (int token = 0; token < int'(ticket.tokens); token++) begin
      beat.token = token;
      beat.token_valid = 1;
      beat.last = token == int'(ticket.tokens) - 1;
      beat.mask = key_mask[ticket.tile_buf][token] || value_mask[ticket.tile_buf][token] ||
          key_nbr_masked[ticket.tile_buf][token] || value_nbr_masked[ticket.tile_buf][token];
      for (int lane = 0; lane < QueryLanes; lane++) begin
        real dot, magnitude, factor;
        dot = 0.0;
        magnitude = 0.0;
        for (int dim = 0; dim < int'(job_desc.head_dim); dim++) begin
          real product;
          product = bf16_value(queries[ticket.head][ticket.group][lane][dim]) *
              bf16_value(keys[ticket.tile_buf][token][dim]);
          dot += product;
          magnitude += (product < 0) ? -product : product;
        end
        factor = ScoreScale * fp32_value(key_scale[ticket.tile_buf][token]);
        beat.score[lane] = dot * factor + fp32_value(nbr_bias[row_nbr[ticket.tile_buf][token]]);
        beat.bound[lane] = (magnitude * (2.0 ** -20) + (dot < 0 ? -dot : dot) * (2.0 ** -22)) *
            (factor < 0 ? -factor : factor) + (beat.score[lane] < 0 ? -beat.score[lane] : beat.score[lane]) *
            (2.0 ** -23) + 1e-30;
      end
      expected.push_back(beat);
    end
  endtask

  // ---------------------------------------------------------------------------
  // SCORE CHECK
  // ---------------------------------------------------------------------------
  int unsigned beats_seen;
  int unsigned errors;
  int unsigned stall_percent;

  always @(posedge clk) begin
    if (rst_n && score_bus.valid && score_bus.ready) begin
      beat_t want;
      beats_seen++;
      if (expected.size() == 0) begin
        errors++;
        $error("unexpected score beat");
      end else begin
        want = expected.pop_front();
        if (score_bus.ticket !== want.ticket || score_bus.token_valid !== want.token_valid ||
            score_bus.last !== want.last || score_bus.mask !== want.mask ||
            (want.token_valid && score_bus.token !== TokenW'(want.token))) begin
          errors++;
          if (errors < 10) $error("beat %0d: ticket, token, last or mask differ", beats_seen);
        end
        if (want.token_valid && !want.mask) begin
          for (int lane = 0; lane < QueryLanes; lane++) begin
            real seen;
            seen = fp32_value(score_bus.score[lane]);
            if (seen - want.score[lane] > want.bound[lane] || want.score[lane] - seen > want.bound[lane]) begin
              errors++;
              if (errors < 10)
                $error(
                    "beat %0d lane %0d: score %g, expected %g +- %g",
                    beats_seen,
                    lane,
                    seen,
                    want.score[lane],
                    want.bound[lane]
                );
            end
          end
          if (score_bus.qflag_input != '0 || score_bus.qflag_result != '0) begin
            errors++;
            $error("beat %0d: query flags set on finite data", beats_seen);
          end
        end
      end
    end
  end

  always @(negedge clk) score_bus.ready = ($urandom_range(99, 0) >= stall_percent);

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic bf16_t random_bf16();
    return {1'($urandom), 8'($urandom_range(131, 122)), 7'($urandom)};
  endfunction

  task automatic fill_tile(int buf_index, int tokens, int head, int tile, bit mask_all);
    for (int token = 0; token < TileTokens; token++) begin
      for (int dim = 0; dim < DimLanes; dim++) begin
        keys[buf_index][token][dim] = random_bf16();
        // stale non-finite data above the head dimension
        if (dim >= int'(job_desc.head_dim) && $urandom_range(3, 0) == 0)
          keys[buf_index][token][dim] = 16'h7f80;
      end
      key_mask[buf_index][token] = (token >= tokens) || ($urandom_range(19, 0) == 0);
      value_mask[buf_index][token] = (token >= tokens) || ($urandom_range(19, 0) == 0);
      // neighbors of 24 rows each, so neighbor 2 spans tiles 0 and 1
      row_nbr[buf_index][token] = NeighborW'((tile * TileTokens + token) / 24);
      key_scale[buf_index][token] = ($urandom_range(1, 0) != 0) ? Fp32One : 32'h3fc0_0000;
      key_nbr_masked[buf_index][token] = 1'b0;
      value_nbr_masked[buf_index][token] = 1'b0;
      // neighbor 2 masked as a whole on head 1
      if (head == 1 && row_nbr[buf_index][token] == NeighborW'(2) && token < tokens) begin
        key_nbr_masked[buf_index][token] = 1'b1;
        value_nbr_masked[buf_index][token] = 1'b1;
        key_mask[buf_index][token] = 1'b1;
        value_mask[buf_index][token] = 1'b1;
      end
      if (mask_all) key_mask[buf_index][token] = 1'b1;
      if (token < tokens && !key_nbr_masked[buf_index][token] &&
          (key_mask[buf_index][token] || value_mask[buf_index][token])) begin
        expected_masked_rows++;
      end
    end
  endtask

  task automatic send_ticket(ticket_t ticket);
    ticket_bus.valid  = 1'b1;
    ticket_bus.ticket = ticket;
    do @(posedge clk); while (!ticket_bus.ready);
    #0.1;
    ticket_bus.valid = 1'b0;
  endtask

  // masked_heads have every row masked, late_heads only the rows of their first tile
  task automatic run_job(int head_dim, int stall, logic [Heads-1:0] masked_heads = '0,
                         logic [Heads-1:0] late_heads = '0);
    stall_percent = stall;
    job_desc = '0;
    job_desc.mode = ModeAttention;
    job_desc.head_dim = 8'(head_dim);
    job_desc.score_scale = real_to_fp32_bits(ScoreScale);
    job_desc.bias_en = 1'b1;
    job_desc = with_pass_shape(job_desc);
    for (int nbr = 0; nbr < MaxNeighbors; nbr++)
      nbr_bias[nbr] = real_to_fp32_bits(real'(nbr) * 0.25);
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    expected_masked_rows = 0;
    expected_masked_neighbors = 0;
    expected_no_context = MaxHeads'(masked_heads);
    for (int head = 0; head < Heads; head++) begin
      current_head = head;
      for (int group = 0; group < Groups; group++)
      for (int lane = 0; lane < QueryLanes; lane++)
      for (int dim = 0; dim < DimLanes; dim++)
      queries[head][group][lane][dim] = (dim < head_dim) ? random_bf16() : 16'h7fc0;
      for (int tile = 0; tile < TilesPerHead; tile++) begin
        int tokens;
        int buf_index;
        buf_index = tile % 2;
        tokens = (tile == TilesPerHead - 1) ? $urandom_range(TileTokens, 1) : TileTokens;
        // wait until the previous use of this buffer has left the array
        wait (idle);
        key_landed[buf_index]   = 1'b0;
        value_landed[buf_index] = 1'b0;
        fill_tile(buf_index, tokens, head, tile,
                  masked_heads[head] || (late_heads[head] && tile == 0));
        if (head == 1 && tile == 0) expected_masked_neighbors++;
        fork
          begin
            repeat (3) @(negedge clk);
            key_landed[buf_index] = 1'b1;
            repeat ($urandom_range(40, 5)) @(negedge clk);
            value_landed[buf_index] = 1'b1;  // value half late
          end
        join_none
        for (int group = 0; group < Groups; group++) begin
          ticket_t ticket;
          ticket = '0;
          ticket.head = HeadW'(head);
          ticket.tile = TileW'(tile);
          ticket.group = GroupW'(group);
          ticket.tokens = TokenCountW'(tokens);
          ticket.first_tile = tile == 0;
          ticket.last_tile = tile == TilesPerHead - 1;
          ticket.last_group = group == Groups - 1;
          ticket.tile_buf = buf_index[0];
          expect_phase(ticket);
          send_ticket(ticket);
        end
      end
      begin
        ticket_t ticket;
        ticket = '0;
        ticket.head = HeadW'(head);
        ticket.drain_only = 1'b1;
        expect_phase(ticket);
        send_ticket(ticket);
      end
    end
    wait (expected.size() == 0);
    repeat (30) @(negedge clk);
    if (masked_rows != expected_masked_rows || masked_neighbors != 16'(expected_masked_neighbors) ||
        no_context_mask != expected_no_context) begin
      errors++;
      $error(
          "counts: masked rows %0d (expected %0d), masked neighbors %0d (expected %0d), no-context %b",
          masked_rows, expected_masked_rows, masked_neighbors, expected_masked_neighbors,
          no_context_mask);
    end
  endtask

  // ---------------------------------------------------------------------------
  // NO-CONTEXT MASK
  // ---------------------------------------------------------------------------
  // The sequencer copies the mask into the job result as it stands. A bit may
  // rise only once the last tile of its head has been issued, and it holds
  // until the next job starts.
  logic [MaxHeads-1:0] last_tile_issued;
  logic [MaxHeads-1:0] no_context_seen;

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      last_tile_issued = '0;
      no_context_seen  = '0;
    end else begin
      if ((no_context_seen & ~no_context_mask) != '0) begin
        errors++;
        $error("no-context mask fell from %b to %b during the job", no_context_seen,
               no_context_mask);
      end
      if ((no_context_mask & ~last_tile_issued) != '0) begin
        errors++;
        $error("no-context mask %b set before the last tile of the head (issued %b)",
               no_context_mask, last_tile_issued);
      end
      no_context_seen = no_context_mask;
      if (ticket_bus.valid && ticket_bus.ready && ticket_bus.ticket.last_tile &&
          !ticket_bus.ticket.drain_only && ticket_bus.ticket.group == '0)
        last_tile_issued[ticket_bus.ticket.head] = 1'b1;
    end
  end

  int unsigned start_cycle;
  int unsigned full_rate_cycles;

  initial begin
    errors = 0;
    beats_seen = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    job_start = 1'b0;
    job_desc = '0;
    ticket_bus.valid = 1'b0;
    ticket_bus.ticket = '0;
    key_landed = '0;
    value_landed = '0;
    stall_percent = 0;
    current_head = 0;
    nbr_bias = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        run_job(DimLanes, 0);
        run_job(32, 30);
        run_job((DimLanes >= 96) ? 96 : 32, 10);
        run_job(32, 20, 2'b01, 2'b10);
      end
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $error("watchdog: %0d cycles", WatchdogCycles);
        errors++;
      end
    join_any
    $display("score beats checked: %0d", beats_seen);
    if (errors == 0 && beats_seen > 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
