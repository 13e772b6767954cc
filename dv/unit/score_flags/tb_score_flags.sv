// Score array and softmax in a chain: query flags, non-finite and huge scores, no-context heads, flush and rate.
module tb_score_flags;
  import gxa_pkg::*;

  localparam int unsigned Heads = 2;
  localparam int unsigned Groups = 2;
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned FlushIdleCycles = 8;
  localparam int unsigned RateTiles = 16;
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
  logic nonfinite_used;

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
      .no_context_mask (no_context_mask),
      .nonfinite_used  (nonfinite_used)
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
  logic value_nonfinite[2][TileTokens];
  logic [1:0] key_landed;
  logic [1:0] value_landed;
  logic [MaxGroups-1:0] query_loaded;
  int current_head;
  int unsigned query_reads;
  int unsigned query_releases;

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
      value_bus.rd_nbr_masked <= 1'b0;
      value_bus.rd_nonfinite <= value_nonfinite[value_bus.rd_buf][value_bus.rd_token];
      value_bus.rd_nbr <= row_nbr[value_bus.rd_buf][value_bus.rd_token];
      value_bus.rd_scale <= Fp32One;
    end
  end

  always @(posedge clk) begin
    if (rst_n && query_bus.rd_en) query_reads++;
    if (rst_n && query_bus.release_en) query_releases++;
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
  int unsigned prob_tokens;
  int unsigned first_token_cycle;
  int unsigned last_token_cycle;
  int unsigned cycle;
  int unsigned errors;
  int unsigned stall_percent;

  always @(posedge clk) cycle++;

  always @(posedge clk) begin
    if (rst_n && prob_bus.valid && prob_bus.ready) begin
      int group;
      int head;
      group = int'(prob_bus.ticket.group);
      head  = int'(prob_bus.ticket.head);
      if (prob_bus.ticket.first_tile && prob_bus.token == '0) head_bad_p[group] = '0;
      if (prob_bus.token_valid) begin
        if (prob_tokens == 0) first_token_cycle = cycle;
        last_token_cycle = cycle;
        prob_tokens++;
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
      value_nonfinite[buf_index][token] = 1'b0;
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
  // contents the caller has placed.
  task automatic run_head(int head, int tiles, int tokens);
    current_head = head;
    key_landed   = '1;
    value_landed = '1;
    for (int tile = 0; tile < tiles; tile++)
      for (int group = 0; group < Groups; group++)
        send_ticket(make_ticket(head, tile, tiles, group, tokens));
    send_drain(head);
  endtask

  function automatic logic sum_at_least_half(fp32_t value);
    return !value[31] && value >= 32'h3eff_0000 && fp32_is_finite(value);
  endfunction

  task automatic expect_clean_sums(string name, int head, logic [QueryLanes-1:0] skip[Groups]);
    for (int group = 0; group < Groups; group++)
      for (int lane = 0; lane < QueryLanes; lane++) begin
        if (skip[group][lane]) continue;
        if (!sum_at_least_half(final_sum[head][group][lane])) begin
          errors++;
          $error("%s: head %0d group %0d lane %0d: final sum %h", name, head, group, lane,
                 final_sum[head][group][lane]);
        end
      end
  endtask

  task automatic expect_flags(string name, int head, logic [QueryLanes-1:0] want_input[Groups],
                              logic [QueryLanes-1:0] want_result[Groups]);
    for (int group = 0; group < Groups; group++) begin
      if (final_qflag_input[head][group] !== want_input[group] ||
          final_qflag_result[head][group] !== want_result[group]) begin
        errors++;
        $error("%s: head %0d group %0d: flags input %b result %b, expected %b and %b", name, head,
               group, final_qflag_input[head][group], final_qflag_result[head][group],
               want_input[group], want_result[group]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------------
  logic [QueryLanes-1:0] none[Groups];
  logic [QueryLanes-1:0] want_input[Groups];
  logic [QueryLanes-1:0] want_result[Groups];

  // A NaN element in one query, and a query whose score overflows from finite operands.
  task automatic query_flags();
    start_job(ModeAttention, DimLanes, 1'b0);
    set_queries(DimLanes);
    queries[0][0][1][3] = Bf16QuietNan;
    for (int dim = 0; dim < DimLanes; dim++) queries[0][1][0][dim] = 16'h7180;  // 2^100
    fill_tile(0, 0, DimLanes);
    fill_tile(1, 1, DimLanes);
    for (int dim = 0; dim < DimLanes; dim++) keys[1][5][dim] = 16'h7180;
    run_head(0, 2, TileTokens);
    wait_idle();
    want_input = none;
    want_result = none;
    want_input[0][1] = 1'b1;
    want_result[1][0] = 1'b1;
    expect_flags("query flags", 0, want_input, want_result);
    expect_clean_sums("query flags", 0, '{want_input[0], want_result[1]});
    if (finals_seen != Groups) begin
      errors++;
      $error("query flags: %0d final beats", finals_seen);
    end
  endtask

  // A key row with an infinite element passed on under the NaN policy gives
  // +Inf on a lane with a positive query element and -Inf on a negative one.
  task automatic key_infinity();
    start_job(ModeAttention, DimLanes, 1'b1);
    set_queries(DimLanes);
    queries[0][0][0][0] = 16'h3f80;
    queries[0][0][1][0] = 16'hbf80;
    fill_tile(0, 0, DimLanes);
    fill_tile(1, 1, DimLanes);
    keys[0][3][0] = 16'h7f80;
    key_nonfinite[0][3] = 1'b1;
    run_head(0, 2, TileTokens);
    wait_idle();
    want_input  = none;
    want_result = none;
    for (int lane = 0; lane < QueryLanes; lane++) begin
      want_input[0][lane] = !queries[0][0][lane][0][15];
      want_input[1][lane] = !queries[0][1][lane][0][15];
    end
    expect_flags("key infinity", 0, want_input, want_result);
    expect_clean_sums("key infinity", 0, want_input);
  endtask

  // Every key row carries +Inf, so a lane with a negative query element sees
  // only -Inf scores and must be flagged as well.
  task automatic key_infinity_everywhere();
    start_job(ModeAttention, DimLanes, 1'b1);
    set_queries(DimLanes);
    fill_tile(0, 0, DimLanes);
    fill_tile(1, 1, DimLanes);
    for (int buf_index = 0; buf_index < 2; buf_index++)
      for (int token = 0; token < TileTokens; token++) begin
        keys[buf_index][token][0] = 16'h7f80;
        key_nonfinite[buf_index][token] = 1'b1;
      end
    run_head(0, 2, TileTokens);
    wait_idle();
    want_input  = '{'1, '1};
    want_result = none;
    expect_flags("key infinity everywhere", 0, want_input, want_result);
  endtask

  // A finite bias near the top of the FP32 range gives scores whose scaled
  // form overflows; the softmax must still give p in [0, 1].
  task automatic huge_scores();
    start_job(ModeAttention, DimLanes, 1'b0);
    set_queries(DimLanes);
    fill_tile(0, 0, DimLanes);
    fill_tile(1, 1, DimLanes);
    nbr_bias[1] = 32'h7f61_b1e6;  // 3.0e38
    nbr_bias[2] = 32'hff61_b1e6;
    run_head(0, 2, TileTokens);
    wait_idle();
    expect_flags("huge scores", 0, none, none);
    expect_clean_sums("huge scores", 0, none);
  endtask

  // NONFINITE_INPUT SCOPE
  // A row passed on with a non-finite element flags the job only when the
  // other half leaves its token unmasked. Pooled jobs read no keys.
  task automatic nonfinite_job(string name, mode_e mode, int case_index, logic want);
    start_job(mode, DimLanes, 1'b1);
    set_queries(DimLanes);
    fill_tile(0, 0, DimLanes);
    fill_tile(1, 1, DimLanes);
    key_nonfinite[0][3] = 1'b1;
    value_mask[0][3] = 1'b1;
    value_nonfinite[1][9] = mode == ModeAttention;  // key masks apply in attention only
    key_mask[1][9] = 1'b1;
    case (case_index)
      1: value_nonfinite[1][20] = 1'b1;
      2: key_nonfinite[0][30] = 1'b1;
      default: ;
    endcase
    if (mode == ModeAttention) begin
      run_head(0, 2, TileTokens);
    end else begin
      current_head = 0;
      key_landed   = '0;
      value_landed = '1;
      for (int tile = 0; tile < 2; tile++) begin
        ticket_t ticket;
        ticket = make_ticket(0, tile, 2, 0, TileTokens);
        ticket.last_group = 1'b1;
        send_ticket(ticket);
      end
      send_drain(0);
    end
    wait_idle();
    if (nonfinite_used !== want) begin
      errors++;
      $error("nonfinite scope, %s: nonfinite_used %b, expected %b", name, nonfinite_used, want);
    end
  endtask

  task automatic nonfinite_scope();
    nonfinite_job("both masked by the other half", ModeAttention, 0, 1'b0);
    nonfinite_job("unmasked value row", ModeAttention, 1, 1'b1);
    nonfinite_job("unmasked key row", ModeAttention, 2, 1'b1);
    nonfinite_job("pooled, key rows unread", ModePoolSum, 2, 1'b0);
    nonfinite_job("pooled, unmasked value row", ModePoolSum, 1, 1'b1);
  endtask

  // Head 0 has tokens that are all masked and one query with a NaN element,
  // which must still reach the output flagged. Head 1 has no tokens and no
  // query loads at all.
  task automatic no_context();
    int unsigned reads_before;
    int unsigned releases_before;
    start_job(ModeAttention, DimLanes, 1'b0);
    set_queries(DimLanes);
    queries[0][1][2][DimLanes-1] = Bf16QuietNan;
    fill_tile(0, 0, DimLanes);
    for (int token = 0; token < TileTokens; token++) begin
      key_mask[0][token]   = token[0];
      value_mask[0][token] = !token[0];
    end
    current_head = 0;
    key_landed   = '1;
    value_landed = '1;
    for (int group = 0; group < Groups; group++)
      send_ticket(make_ticket(0, 0, 1, group, TileTokens));
    send_drain(0);
    wait_idle();
    reads_before = query_reads;
    releases_before = query_releases;
    current_head = 1;
    query_loaded = '0;
    for (int group = 0; group < Groups; group++) send_ticket(make_ticket(1, 0, 1, group, 0));
    send_drain(1);
    wait_idle();
    if (no_context_mask[1:0] != 2'b11) begin
      errors++;
      $error("no context: mask %b, expected 11", no_context_mask);
    end
    if (query_reads != reads_before || query_releases != releases_before) begin
      errors++;
      $error("no context: zero-token head read %0d and released %0d query groups",
             query_reads - reads_before, query_releases - releases_before);
    end
    for (int head = 0; head < 2; head++)
      for (int group = 0; group < Groups; group++) begin
        logic [QueryLanes-1:0] want;
        want = (head == 0 && group == 1) ? QueryLanes'(1 << 2) : '0;
        if (final_sum[head][group] != '0 || final_qflag_input[head][group] != want ||
          final_qflag_result[head][group] != '0) begin
          errors++;
          $error("no context: head %0d group %0d sum %h or input flags %b (expected %b) wrong",
                 head, group, final_sum[head][group][0], final_qflag_input[head][group], want);
        end
      end
    if (finals_seen != 2 * Groups) begin
      errors++;
      $error("no context: %0d final beats, expected %0d", finals_seen, 2 * Groups);
    end
  endtask

  // Flush in the middle of a phase, then a clean job on the same units.
  task automatic flush_mid_phase();
    int unsigned waited;
    start_job(ModeAttention, DimLanes, 1'b0);
    set_queries(DimLanes);
    fill_tile(0, 0, DimLanes);
    fill_tile(1, 1, DimLanes);
    prob_tokens = 0;
    fork
      run_head(0, 2, TileTokens);
      wait (prob_tokens >= TileTokens + 20);
    join_any
    disable fork;
    ticket_bus.valid = 1'b0;
    @(negedge clk);
    flush = 1'b1;
    key_landed = '0;
    value_landed = '0;
    @(negedge clk);
    flush  = 1'b0;
    waited = 0;
    while (!(score_idle && softmax_idle) && waited < FlushIdleCycles) begin
      @(negedge clk);
      waited++;
    end
    if (!(score_idle && softmax_idle)) begin
      errors++;
      $error("flush: not idle %0d cycles after the flush", FlushIdleCycles);
    end
    repeat (10) @(negedge clk);
    if (!(score_idle && softmax_idle) || score_bus.valid || prob_bus.valid) begin
      errors++;
      $error("flush: work reappeared after the flush");
    end

    // the next job starts clean
    start_job(ModeAttention, DimLanes, 1'b0);
    set_queries(DimLanes);
    fill_tile(0, 0, DimLanes);
    fill_tile(1, 1, DimLanes);
    run_head(0, 2, TileTokens);
    wait_idle();
    expect_flags("after flush", 0, none, none);
    expect_clean_sums("after flush", 0, none);
    if (finals_seen != Groups) begin
      errors++;
      $error("after flush: %0d final beats", finals_seen);
    end
  endtask

  // Tokens a cycle at the softmax output over a long run without stalls.
  task automatic sustained_rate();
    real rate;
    stall_percent = 0;
    start_job(ModeAttention, DimLanes, 1'b0);
    set_queries(DimLanes);
    fill_tile(0, 0, DimLanes);
    fill_tile(1, 1, DimLanes);
    prob_tokens = 0;
    run_head(0, RateTiles, TileTokens);
    wait_idle();
    rate = real'(prob_tokens) / real'(last_token_cycle - first_token_cycle + 1);
    $display("sustained rate: %0d tokens in %0d cycles, %f tokens a cycle", prob_tokens,
             last_token_cycle - first_token_cycle + 1, rate);
    if (prob_tokens != RateTiles * Groups * TileTokens || rate < 1.0) begin
      errors++;
      $error("sustained rate %f tokens a cycle, required 1.0", rate);
    end
    stall_percent = 10;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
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
    prob_tokens = 0;
    for (int group = 0; group < Groups; group++) none[group] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        query_flags();
        key_infinity();
        key_infinity_everywhere();
        huge_scores();
        no_context();
        nonfinite_scope();
        flush_mid_phase();
        sustained_rate();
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
