// Included inside the module of a testbench that imports gxa_pkg and
// gxa_fp32_real_pkg, ahead of its scenarios.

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
  logic value_nbr_masked[2][TileTokens] = '{default: '0};
  logic value_nonfinite[2][TileTokens] = '{default: '0};
  logic [1:0] key_landed;
  logic [1:0] value_landed;
  logic [MaxGroups-1:0] query_loaded;
  int current_head;
  int unsigned query_reads;
  int unsigned query_releases;
  int unsigned key_releases;
  int unsigned key_reads;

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
      value_bus.rd_nonfinite <= value_nonfinite[value_bus.rd_buf][value_bus.rd_token];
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
      if (prob_bus.token_valid) begin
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

  task automatic start_job(mode_e mode, int head_dim, logic nan_propagate, int heads = 0,
                           int queries = 0, int group_size = 1);
    job_desc = '0;
    job_desc.mode = mode;
    job_desc.head_dim = 8'(head_dim);
    job_desc.score_scale = real_to_fp32_bits(ScoreScale);
    job_desc.bias_en = 1'b1;
    job_desc.nan_propagate = nan_propagate;
    job_desc.head_count = 8'(heads);
    job_desc.query_count = 8'(queries);
    job_desc.group_size_m1 = 4'(group_size - 1);
    job_desc = with_pass_shape(job_desc);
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
    for (int tile = 0; tile < tiles; tile++) begin
      int tile_tokens;
      tile_tokens = (tile == tiles - 1) ? last_tokens : tokens;
      for (int group = 0; group < Groups; group++)
        send_ticket(make_ticket(head, tile, tiles, group, tile_tokens));
    end
    send_drain(head);
  endtask

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  task automatic init_chain();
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
  endtask

  task automatic finish_test();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  endtask

  task automatic watchdog();
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: %0d cycles", WatchdogCycles);
    errors++;
  endtask
