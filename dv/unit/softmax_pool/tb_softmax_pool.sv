// Score array and softmax in a chain: pooled sum, mean and max, and a rescale beyond the exponent range.
module tb_softmax_pool;
  import gxa_pkg::*;
  import gxa_fp32_real_pkg::*;

  `include "gxa_score_chain.svh"

  // ---------------------------------------------------------------------------
  // POOLED AND RESCALE MONITOR
  // ---------------------------------------------------------------------------
  logic [QueryLanes-1:0] shift_flush_seen[Heads][Groups];  // on the first beat of tile 1
  logic [QueryLanes-1:0][8:0] shift_seen[Heads][Groups];
  int unsigned ones_seen[Heads];  // tokens with p = 1 in lane 0
  int unsigned masked_seen[Heads];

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
      if (mode == ModePoolMean) want = real_to_fp32_bits(expected_count[head]);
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
    nbr_bias[0] = real_to_fp32_bits(-bias);
    nbr_bias[1] = real_to_fp32_bits(bias);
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
    init_chain();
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
      watchdog();
    join_any
    finish_test();
  end

  // pooled counts and rescale shifts
  always @(posedge clk) begin
    if (rst_n && prob_bus.valid && prob_bus.ready && prob_bus.token_valid) begin
      int group;
      int head;
      group = int'(prob_bus.ticket.group);
      head  = int'(prob_bus.ticket.head);
      if (prob_bus.ticket.tile == TileW'(1) && prob_bus.token == '0) begin
        shift_flush_seen[head][group] = prob_bus.shift_flush;
        shift_seen[head][group] = prob_bus.shift;
      end
      if (prob_bus.prob[0] == Fp32One) ones_seen[head]++;
      if (prob_bus.mask) masked_seen[head]++;
    end
  end

endmodule
