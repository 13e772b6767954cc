// Score array and softmax in a chain: query flags, non-finite and huge scores, no-context heads, flush and rate.
module tb_score_flags;
  import gxa_pkg::*;
  import gxa_fp32_real_pkg::*;

  localparam int unsigned FlushIdleCycles = 8;
  localparam int unsigned RateTiles = 16;

  `include "gxa_score_chain.svh"

  // ---------------------------------------------------------------------------
  // RATE MONITOR
  // ---------------------------------------------------------------------------
  int unsigned prob_tokens;
  int unsigned first_token_cycle;
  int unsigned last_token_cycle;
  int unsigned cycle;

  always @(posedge clk) cycle++;

  always @(posedge clk) begin
    if (rst_n && prob_bus.valid && prob_bus.ready && prob_bus.token_valid) begin
      if (prob_tokens == 0) first_token_cycle = cycle;
      last_token_cycle = cycle;
      prob_tokens++;
    end
  end

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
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
    run_head(0, 2, TileTokens, TileTokens);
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
    run_head(0, 2, TileTokens, TileTokens);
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
    run_head(0, 2, TileTokens, TileTokens);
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
    run_head(0, 2, TileTokens, TileTokens);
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
      run_head(0, 2, TileTokens, TileTokens);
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

  // H 8, G 4, Nq 16 runs as two passes of four query heads. Every row of pass
  // 0 is masked, and pass 1 loses neighbor 0 (rows 0 to 39) to its scales.
  // Each masked row and neighbor counts once for every head of its pass.
  task automatic grouped_counts();
    start_job(ModeAttention, DimLanes, 1'b0, 8, 16, 4);
    if (job_desc.pass_heads != 5'd4 || job_desc.pass_count != 5'd2) begin
      errors++;
      $error("grouped counts: pass shape %0d heads, %0d passes", job_desc.pass_heads,
             job_desc.pass_count);
    end
    set_queries(DimLanes);

    // pass 0
    fill_tile(0, 0, DimLanes);
    for (int token = 0; token < TileTokens; token++) begin
      key_mask[0][token]   = token[0];
      value_mask[0][token] = !token[0];
    end
    run_head(0, 1, TileTokens, TileTokens);
    wait_idle();

    // pass 1
    fill_tile(0, 0, DimLanes);
    for (int token = 0; token < 40; token++) begin
      value_mask[0][token] = 1'b1;
      value_nbr_masked[0][token] = 1'b1;
    end
    run_head(1, 1, TileTokens, TileTokens);
    wait_idle();

    if (masked_rows != 32'(4 * TileTokens) || masked_neighbors != 16'd4) begin
      errors++;
      $error("grouped counts: %0d masked rows and %0d masked neighbors, expected %0d and 4",
             masked_rows, masked_neighbors, 4 * TileTokens);
    end
    if (no_context_mask[7:0] != 8'h0f || no_context_mask[MaxHeads-1:8] != '0) begin
      errors++;
      $error("grouped counts: no-context mask %b, expected heads 0 to 3", no_context_mask);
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
      run_head(0, 2, TileTokens, TileTokens);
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
    run_head(0, 2, TileTokens, TileTokens);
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
    run_head(0, RateTiles, TileTokens, TileTokens);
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
    init_chain();
    cycle = 0;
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
        grouped_counts();
        nonfinite_scope();
        flush_mid_phase();
        sustained_rate();
      end
      watchdog();
    join_any
    finish_test();
  end

endmodule
