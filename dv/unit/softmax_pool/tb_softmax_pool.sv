// Score array and softmax in a chain: pooled sum, mean and max, and a rescale beyond the exponent range.
module tb_softmax_pool;
  import gxa_pkg::*;

  localparam int unsigned Heads = 2;
  localparam int unsigned Groups = 2;
  localparam int unsigned WatchdogCycles = 60000;
  localparam real ScoreScale = 0.125;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n;

  logic job_start;
  desc_t job_desc;
  logic flush;
  logic score_idle;
  logic softmax_idle;
  fp32_t [MaxNeighbors-1:0] nbr_bias;
  logic [31:0] masked_rows;
  logic [15:0] masked_neighbors;
  logic [MaxHeads-1:0] no_context_mask;

  gxa_ticket_if ticket_bus ();
  gxa_query_rd_if query_bus ();
  gxa_tile_rd_if key_bus ();
  gxa_tile_rd_if value_bus ();
  gxa_score_if score_bus ();
  gxa_prob_if prob_bus ();

  gxa_score_array u_score (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job_start),
      .job_desc        (job_desc),
      .flush           (flush),
      .idle            (score_idle),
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

  gxa_softmax u_softmax (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_start(job_start),
      .job_desc (job_desc),
      .flush    (flush),
      .idle     (softmax_idle),
      .score_in (score_bus.sink),
      .prob_out (prob_bus.source)
  );

  // ---------------------------------------------------------------------------
  // BEHAVIORAL BUFFERS
  // ---------------------------------------------------------------------------
  bf16_t queries[Heads][Groups][QueryLanes][DimLanes];
  bf16_t keys[2][TileTokens][DimLanes];
  logic key_mask[2][TileTokens];
  logic key_nonfinite[2][TileTokens];
  logic [NeighborW-1:0] row_nbr[2][TileTokens];
  logic value_mask[2][TileTokens];
  logic value_nbr_masked[2][TileTokens];
  logic [1:0] key_landed;
  logic [1:0] value_landed;
  logic [MaxGroups-1:0] query_loaded;
  int current_head;
  int unsigned query_reads;
  int unsigned query_releases;
  int unsigned key_releases;
  int unsigned key_reads;
  logic [QueryLanes-1:0] shift_flush_seen[Heads][Groups];  // on the first beat of tile 1
  logic [QueryLanes-1:0][8:0] shift_seen[Heads][Groups];
  int unsigned ones_seen[Heads];  // tokens with p = 1 in lane 0
  int unsigned masked_seen[Heads];

  assign query_bus.loaded = query_loaded;
  assign key_bus.landed = key_landed;
  assign value_bus.landed = value_landed;

  // The behavioral buffers always hold the fill the array waits for.
  assign key_bus.fill_gen = u_score.key_gen_expected;
  assign value_bus.fill_gen = u_score.value_gen_expected;

  always_ff @(posedge clk) begin
    if (query_bus.rd_en) begin
      for (int elem = 0; elem < AxiDataW / 16; elem++) begin
        query_bus.rd_data[elem*16+:16] <= queries[current_head][query_bus.rd_group][query_bus.rd_lane]
            [query_bus.rd_segment*(AxiDataW/16)+elem];
      end
      query_bus.rd_nonfinite <= 1'b0;
      for (int dim = 0; dim < int'(job_desc.head_dim); dim++) begin
        if (!bf16_is_finite(queries[current_head][query_bus.rd_group][query_bus.rd_lane][dim]))
          query_bus.rd_nonfinite <= 1'b1;
      end
    end
    if (key_bus.rd_en) begin
      for (int dim = 0; dim < DimLanes; dim++)
      key_bus.rd_data[dim] <= keys[key_bus.rd_buf][key_bus.rd_token][dim];
      key_bus.rd_mask <= key_mask[key_bus.rd_buf][key_bus.rd_token];
      key_bus.rd_nbr_masked <= 1'b0;
      key_bus.rd_nonfinite <= key_nonfinite[key_bus.rd_buf][key_bus.rd_token];
      key_bus.rd_nbr <= row_nbr[key_bus.rd_buf][key_bus.rd_token];
      key_bus.rd_scale <= Fp32One;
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

  always @(posedge clk) begin
    if (rst_n && query_bus.rd_en) query_reads++;
    if (rst_n && query_bus.release_en) query_releases++;
    if (rst_n && key_bus.release_en) key_releases++;
    if (rst_n && key_bus.rd_en) key_reads++;
  end

  // ---------------------------------------------------------------------------
  // PROBABILITY MONITOR
  // ---------------------------------------------------------------------------
  // Final sums and flags of each head and group, and per lane whether any
  // token of the head got a NaN or a p above 1.
  fp32_t [QueryLanes-1:0] final_sum[Heads][Groups];
  logic [QueryLanes-1:0] final_qflag_input[Heads][Groups];
  logic [QueryLanes-1:0] final_qflag_result[Heads][Groups];
  logic [QueryLanes-1:0] head_bad_p[Groups];
  int unsigned finals_seen;
  int unsigned errors;
  int unsigned stall_percent;


  always @(posedge clk) begin
    if (rst_n && prob_bus.valid && prob_bus.ready) begin
      int group;
      int head;
      group = int'(prob_bus.ticket.group);
      head  = int'(prob_bus.ticket.head);
      if (prob_bus.ticket.first_tile && prob_bus.token == '0) head_bad_p[group] = '0;
      if (prob_bus.token_valid && prob_bus.ticket.tile == TileW'(1) && prob_bus.token == '0) begin
        shift_flush_seen[head][group] = prob_bus.shift_flush;
        shift_seen[head][group] = prob_bus.shift;
      end
      if (prob_bus.token_valid) begin
        if (prob_bus.prob[0] == Fp32One) ones_seen[head]++;
        if (prob_bus.mask) masked_seen[head]++;
        for (int lane = 0; lane < QueryLanes; lane++) begin
          if (!fp32_is_finite(
                  prob_bus.prob[lane]
              ) || prob_bus.prob[lane][31] || prob_bus.prob[lane] > Fp32One)
            head_bad_p[group][lane] = 1'b1;
        end
      end
      if (prob_bus.last && prob_bus.ticket.last_tile && !prob_bus.ticket.drain_only) begin
        final_sum[head][group] = prob_bus.sum;
        final_qflag_input[head][group] = prob_bus.qflag_input;
        final_qflag_result[head][group] = prob_bus.qflag_result;
        finals_seen++;
        // a lane that saw a bad p must carry a query flag
        for (int lane = 0; lane < QueryLanes; lane++) begin
          if (head_bad_p[group][lane] && !prob_bus.qflag_input[lane] && !prob_bus.qflag_result[lane]) begin
            errors++;
            $error("head %0d group %0d lane %0d: p NaN or outside [0, 1] on an unflagged query",
                   head, group, lane);
          end
        end
      end
    end
  end

  always @(negedge clk) prob_bus.ready = ($urandom_range(99, 0) >= stall_percent);

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  function automatic bf16_t random_bf16();
    return {1'($urandom), 8'($urandom_range(129, 124)), 7'($urandom)};
  endfunction

  task automatic set_queries(int head_dim);
    for (int head = 0; head < Heads; head++)
      for (int group = 0; group < Groups; group++)
        for (int lane = 0; lane < QueryLanes; lane++)
          for (int dim = 0; dim < DimLanes; dim++)
            queries[head][group][lane][dim] = (dim < head_dim) ? random_bf16() : Bf16QuietNan;
  endtask

  // ordinary rows, neighbors of 40 rows, nothing masked
  task automatic fill_tile(int buf_index, int tile, int head_dim);
    for (int token = 0; token < TileTokens; token++) begin
      for (int dim = 0; dim < DimLanes; dim++)
      keys[buf_index][token][dim] = (dim < head_dim) ? random_bf16() : 16'h7f80;
      key_mask[buf_index][token] = 1'b0;
      key_nonfinite[buf_index][token] = 1'b0;
      value_mask[buf_index][token] = 1'b0;
      value_nbr_masked[buf_index][token] = 1'b0;
      row_nbr[buf_index][token] = NeighborW'((tile * TileTokens + token) / 40);
    end
  endtask

  task automatic send_ticket(ticket_t ticket);
    ticket_bus.valid  = 1'b1;
    ticket_bus.ticket = ticket;
    do @(posedge clk); while (!ticket_bus.ready);
    #0.1;
    ticket_bus.valid = 1'b0;
  endtask

  function automatic ticket_t make_ticket(int head, int tile, int tiles, int group, int tokens);
    ticket_t ticket;
    ticket = '0;
    ticket.head = HeadW'(head);
    ticket.tile = TileW'(tile);
    ticket.group = GroupW'(group);
    ticket.tokens = TokenCountW'(tokens);
    ticket.first_tile = tile == 0;
    ticket.last_tile = tile == tiles - 1;
    ticket.last_group = group == Groups - 1;
    ticket.tile_buf = 1'(tile);
    return ticket;
  endfunction

  task automatic send_drain(int head);
    ticket_t ticket;
    ticket = '0;
    ticket.head = HeadW'(head);
    ticket.drain_only = 1'b1;
    send_ticket(ticket);
  endtask

  task automatic start_job(mode_e mode, int head_dim, logic nan_propagate);
    job_desc = '0;
    job_desc.mode = mode;
    job_desc.head_dim = 8'(head_dim);
    job_desc.score_scale = $shortrealtobits(shortreal'(ScoreScale));
    job_desc.bias_en = 1'b1;
    job_desc.nan_propagate = nan_propagate;
    for (int nbr = 0; nbr < MaxNeighbors; nbr++) nbr_bias[nbr] = '0;
    for (int head = 0; head < Heads; head++)
      for (int group = 0; group < Groups; group++) begin
        final_sum[head][group] = '0;
        final_qflag_input[head][group] = '0;
        final_qflag_result[head][group] = '0;
      end
    finals_seen  = 0;
    query_loaded = '1;
    key_landed   = '0;
    value_landed = '0;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  task automatic wait_idle();
    do @(negedge clk); while (!(score_idle && softmax_idle));
    repeat (4) @(negedge clk);
  endtask

  // One head over tiles that alternate between the two buffers, whose
  // contents the caller has placed. Keys land only in attention mode.
  task automatic run_head(int head, int tiles, int tokens, int last_tokens);
    current_head = head;
    if (job_desc.mode == ModeAttention) key_landed = '1;
    value_landed = '1;
    for (int tile = 0; tile < tiles; tile++)
      for (int group = 0; group < Groups; group++)
        send_ticket(make_ticket(head, tile, tiles, group, (tile == tiles - 1) ? last_tokens : tokens
                    ));
    send_drain(head);
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------------
  int unsigned expected_count [Heads];
  int unsigned expected_masked[Heads];

  task automatic send_pooled_ticket(int head, int tile, int tiles, int tokens);
    ticket_t ticket;
    ticket = make_ticket(head, tile, tiles, 0, tokens);
    ticket.last_group = 1'b1;
    send_ticket(ticket);
  endtask

  // Random value masks, neighbor 1 masked as a whole, key side band full of
  // masks that pooled modes must ignore.
  task automatic fill_pooled(int buf_index, int tile, int tokens, int head, logic all_masked);
    fill_tile(buf_index, tile, DimLanes);
    for (int token = 0; token < TileTokens; token++) begin
      key_mask[buf_index][token] = $urandom_range(1, 0) != 0;
      key_nonfinite[buf_index][token] = $urandom_range(1, 0) != 0;
      value_mask[buf_index][token] = all_masked || token >= tokens || $urandom_range(6, 0) == 0;
      value_nbr_masked[buf_index][token] = row_nbr[buf_index][token] == NeighborW'(1);
      if (token < tokens) begin
        if (value_mask[buf_index][token] || value_nbr_masked[buf_index][token])
          expected_masked[head]++;
        else expected_count[head]++;
      end
    end
  endtask

  task automatic pooled(mode_e mode, string name);
    int unsigned reads_before;
    int unsigned key_before;
    int unsigned last_tokens;
    start_job(mode, DimLanes, 1'b0);
    set_queries(DimLanes);
    query_loaded = '0;
    reads_before = query_reads + query_releases;
    key_before   = key_reads + key_releases;
    for (int head = 0; head < Heads; head++) begin
      expected_count[head] = 0;
      expected_masked[head] = 0;
      ones_seen[head] = 0;
      masked_seen[head] = 0;
    end

    // head 0: a full tile and a partial one, values landing one at a time
    last_tokens  = 37;
    current_head = 0;
    fill_pooled(0, 0, TileTokens, 0, 1'b0);
    fill_pooled(1, 1, last_tokens, 0, 1'b0);
    fork
      begin
        value_landed[0] = 1'b1;
        repeat (100) @(negedge clk);
        value_landed[1] = 1'b1;
      end
      begin
        send_pooled_ticket(0, 0, 2, TileTokens);
        send_pooled_ticket(0, 1, 2, last_tokens);
        send_drain(0);
      end
    join
    wait_idle();

    // head 1: every value row masked
    current_head = 1;
    value_landed = '0;
    fill_pooled(0, 0, TileTokens, 1, 1'b1);
    value_landed = 2'b01;
    send_pooled_ticket(1, 0, 1, TileTokens);
    send_drain(1);
    wait_idle();

    if (key_landed != '0 || query_reads + query_releases != reads_before ||
        key_reads + key_releases != key_before) begin
      errors++;
      $error("%s: keys or queries read or released in a pooled job", name);
    end
    for (int head = 0; head < Heads; head++) begin
      fp32_t want;
      if (mode == ModePoolMean) want = $shortrealtobits(shortreal'(expected_count[head]));
      else want = (expected_count[head] != 0) ? Fp32One : '0;
      if (final_sum[head][0] != {QueryLanes{want}}) begin
        errors++;
        $error("%s head %0d: final sum %h, expected %h in every lane (%0d unmasked rows)", name,
               head, final_sum[head][0][0], want, expected_count[head]);
      end
      if (ones_seen[head] != expected_count[head] || masked_seen[head] != expected_masked[head]) begin
        errors++;
        $error("%s head %0d: %0d tokens with p = 1 and %0d masked, expected %0d and %0d", name,
               head, ones_seen[head], masked_seen[head], expected_count[head],
               expected_masked[head]);
      end
      if (final_qflag_input[head][0] != '0 || final_qflag_result[head][0] != '0) begin
        errors++;
        $error("%s head %0d: query flags set in a pooled job", name, head);
      end
    end
    if (no_context_mask[1:0] != 2'b10) begin
      errors++;
      $error("%s: no-context mask %b, expected 10", name, no_context_mask[1:0]);
    end
    if (finals_seen != Heads) begin
      errors++;
      $error("%s: %0d final beats, expected %0d", name, finals_seen, Heads);
    end
    $display("%s: unmasked rows %0d and %0d, final sums %h and %h", name, expected_count[0],
             expected_count[1], final_sum[0][0][0], final_sum[1][0][0]);
  endtask

  // Tile 0 scores near -bias and tile 1 near +bias, so the running max of
  // tile 1 is about 2 x 1.44 x bias above that of tile 0.
  task automatic rescale(real bias, logic want_flush, string name);
    start_job(ModeAttention, DimLanes, 1'b0);
    set_queries(DimLanes);
    fill_tile(0, 0, DimLanes);
    fill_tile(1, 1, DimLanes);
    for (int token = 0; token < TileTokens; token++) begin
      row_nbr[0][token] = NeighborW'(0);
      row_nbr[1][token] = NeighborW'(1);
    end
    nbr_bias[0] = $shortrealtobits(shortreal'(-bias));
    nbr_bias[1] = $shortrealtobits(shortreal'(bias));
    for (int head = 0; head < Heads; head++)
      for (int group = 0; group < Groups; group++) begin
        shift_flush_seen[head][group] = 'x;
        shift_seen[head][group] = 'x;
      end
    run_head(0, 2, TileTokens, TileTokens);
    wait_idle();
    for (int group = 0; group < Groups; group++) begin
      logic bad;
      bad = shift_flush_seen[0][group] !== {QueryLanes{want_flush}};
      for (int lane = 0; lane < QueryLanes; lane++) begin
        if (!want_flush && (shift_seen[0][group][lane] < 9'd100 || shift_seen[0][group][lane] > 9'd255))
          bad = 1'b1;
        if (!final_sum[0][group][lane][31] && final_sum[0][group][lane] >= 32'h3eff_0000 &&
            final_sum[0][group][lane] <= 32'h4300_0000)
          continue;
        bad = 1'b1;
      end
      $display("%s group %0d: shift_flush %b, shift of lane 0 %0d, sum of lane 0 %h", name, group,
               shift_flush_seen[0][group], shift_seen[0][group][0], final_sum[0][group][0]);
      if (bad) begin
        errors++;
        $error("%s group %0d: shift_flush %b, shift of lane 0 %0d, sum of lane 0 %h", name, group,
               shift_flush_seen[0][group], shift_seen[0][group][0], final_sum[0][group][0]);
      end
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    job_start = 1'b0;
    job_desc = '0;
    ticket_bus.valid = 1'b0;
    ticket_bus.ticket = '0;
    key_landed = '0;
    value_landed = '0;
    query_loaded = '1;
    stall_percent = 10;
    current_head = 0;
    nbr_bias = '0;
    query_reads = 0;
    query_releases = 0;
    key_releases = 0;
    key_reads = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        pooled(ModePoolSum, "pooled sum");
        pooled(ModePoolMean, "pooled mean");
        pooled(ModePoolMax, "pooled max");
        rescale(50.0, 1'b0, "shift below 256");
        rescale(120.0, 1'b1, "shift of 256 or more");
      end
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $error("watchdog: %0d cycles", WatchdogCycles);
        errors++;
      end
    join_any
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
