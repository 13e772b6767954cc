// Handshake, phase, probability, rescale and running state rules of gxa_softmax, bound into every instance.
module gxa_softmax_chk
  import gxa_pkg::*;
#(
    parameter int unsigned ShiftW = 9
) (
    input logic  clk,
    input logic  rst_n,
    input logic  flush,
    input logic  idle,
    input mode_e mode,
    input logic  nan_propagate,

    // SCORES IN
    input logic                     score_valid,
    input logic                     score_ready,
    input ticket_t                  score_ticket,
    input logic                     score_token_valid,
    input logic    [    TokenW-1:0] score_token,
    input logic                     score_last,
    input logic                     score_mask,
    input fp32_t   [QueryLanes-1:0] score,
    input logic    [QueryLanes-1:0] score_qflag_input,
    input logic    [QueryLanes-1:0] score_qflag_result,

    // PROBABILITIES OUT
    input logic                                 prob_valid,
    input logic                                 prob_ready,
    input ticket_t                              prob_ticket,
    input logic                                 prob_token_valid,
    input logic    [    TokenW-1:0]             prob_token,
    input logic                                 prob_last,
    input logic                                 prob_mask,
    input fp32_t   [QueryLanes-1:0]             prob,
    input logic    [QueryLanes-1:0][ShiftW-1:0] prob_shift,
    input logic    [QueryLanes-1:0]             prob_shift_flush,
    input fp32_t   [QueryLanes-1:0]             prob_sum,
    input logic    [QueryLanes-1:0]             prob_qflag_input,
    input logic    [QueryLanes-1:0]             prob_qflag_result,

    // RUNNING MAX
    input logic                   prep_done,
    input logic                   prep_owns_state,
    input logic  [QueryLanes-1:0] seen_old,
    input fp32_t [QueryLanes-1:0] k_new,
    input fp32_t                  k_old          [QueryLanes]
);

  localparam int unsigned OrderDepth = 32;  // banks, drain pipeline and skid, with room
  localparam int unsigned OrderW = $clog2(OrderDepth);
  localparam int unsigned FlushCycles = 4;
  localparam int unsigned MaxShift = 255;
  localparam int unsigned StreamW = 14;  // tokens of one head, up to 8,192
  // Half of the largest p of a phase less the exp2 error, the smallest running sum once a token counts.
  localparam fp32_t SumFloor = 32'h3eff_0000;

  logic live;
  logic attention;
  logic pool_mean;

  assign live = rst_n && !flush;
  assign attention = mode == ModeAttention;
  assign pool_mean = mode == ModePoolMean;

  function automatic logic [31:0] order_key(fp32_t value);
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  // an FP32 integer: no fraction bits below the binary point
  function automatic logic is_integral(logic [30:0] value);
    if (value[30:23] >= 8'd150) return 1'b1;
    if (value[30:23] < 8'd127) return value[30:0] == '0;
    return (value[22:0] & (23'h7f_ffff >> (value[30:23] - 8'd127))) == '0;
  endfunction

  function automatic fp32_t count_to_fp32(logic [StreamW-1:0] count);
    int unsigned lead;
    lead = 0;
    for (int bit_index = 0; bit_index < StreamW; bit_index++)
    if (count[bit_index]) lead = bit_index;
    if (count == '0) return '0;
    return {1'b0, 8'(127 + lead), 23'(({9'd0, count} << (23 - lead)))};
  endfunction

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  gxa_handshake_chk #(
      .Width($bits(ticket_t) + 3 + TokenW + QueryLanes * 34)
  ) u_score_hs (
      .clk(clk),
      .rst_n(live),
      .flush(flush),
      .valid(score_valid),
      .ready(score_ready),
      .payload({
        score_ticket,
        score_token_valid,
        score_token,
        score_last,
        score_mask,
        score,
        score_qflag_input,
        score_qflag_result
      })
  );

  gxa_handshake_chk #(
      .Width($bits(ticket_t) + 3 + TokenW + QueryLanes * (32 + ShiftW + 1 + 32 + 2))
  ) u_prob_hs (
      .clk(clk),
      .rst_n(live),
      .flush(flush),
      .valid(prob_valid),
      .ready(prob_ready),
      .payload({
        prob_ticket,
        prob_token_valid,
        prob_token,
        prob_last,
        prob_mask,
        prob,
        prob_shift,
        prob_shift_flush,
        prob_sum,
        prob_qflag_input,
        prob_qflag_result
      })
  );

  // ---------------------------------------------------------------------------
  // PHASE ORDER AND TOKEN COUNTS
  // ---------------------------------------------------------------------------
  // Each phase taken in is recorded with its token count, and the phases
  // leave in the same order with the same count and one last beat each.
  ticket_t order_ticket[OrderDepth];
  logic [TokenCountW-1:0] order_tokens[OrderDepth];
  logic [OrderW-1:0] order_head;
  logic [OrderW-1:0] order_tail;
  logic [OrderW:0] order_count;
  logic [TokenCountW-1:0] in_tokens;
  logic [TokenCountW-1:0] out_tokens;
  logic score_take;
  logic prob_take;
  logic phase_in;
  logic phase_out;

  assign score_take = score_valid && score_ready;
  assign prob_take  = prob_valid && prob_ready;
  assign phase_in   = score_take && score_last;
  assign phase_out  = prob_take && prob_last;

  always_ff @(posedge clk) begin
    if (!live) begin
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
      in_tokens   <= '0;
      out_tokens  <= '0;
    end else begin
      if (score_take) in_tokens <= score_last ? '0 : in_tokens + TokenCountW'(score_token_valid);
      if (prob_take) out_tokens <= prob_last ? '0 : out_tokens + TokenCountW'(prob_token_valid);
      if (phase_in) begin
        order_ticket[order_tail] <= score_ticket;
        order_tokens[order_tail] <= in_tokens + TokenCountW'(score_token_valid);
        order_tail <= order_tail + 1'b1;
      end
      if (phase_out) order_head <= order_head + 1'b1;
      order_count <= order_count + (OrderW + 1)'(phase_in) - (OrderW + 1)'(phase_out);
    end
  end

  a_order_room :
  assert property (@(posedge clk) disable iff (!live) order_count < (OrderW + 1)'(OrderDepth))
  else $error("more phases in the softmax than the checker tracks");

  a_prob_ticket_order :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid |-> order_count != '0 && prob_ticket == order_ticket[order_head])
  else $error("probability beat out of phase order");

  a_prob_token_order :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && prob_token_valid |-> TokenCountW'(prob_token) == out_tokens)
  else $error("probability tokens out of order within a phase");

  a_prob_tokens_per_phase :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && prob_last |->
      out_tokens + TokenCountW'(prob_token_valid) == order_tokens[order_head])
  else $error("phase left the softmax with another token count than it came in with");

  a_prob_one_last :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && !prob_last |-> prob_token_valid &&
      out_tokens + 1'b1 < order_tokens[order_head])
  else $error("phase has a beat past its last token");

  a_prob_empty :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && !prob_token_valid |-> prob_last && prob_mask)
  else $error("beat without a token is not the single last beat of its phase");

  // ---------------------------------------------------------------------------
  // PROBABILITIES
  // ---------------------------------------------------------------------------
  a_masked_zero :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && (prob_mask || !prob_token_valid) |-> prob == '0)
  else $error("masked or empty token with p other than 0");

  a_pooled_one :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && !attention && prob_token_valid && !prob_mask |-> prob == {QueryLanes{Fp32One}})
  else $error("pooled unmasked token with p other than 1");

  a_pooled_no_shift :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && !attention |-> prob_shift == '0 && prob_shift_flush == '0)
  else $error("pooled phase with a rescale");

  a_prob_range :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && attention && !nan_propagate |->
      prob_in_range(
      prob, prob_qflag_input | prob_qflag_result
  ))
  else $error("p of an unflagged query outside [0, 1]");

  function automatic logic prob_in_range(fp32_t [QueryLanes-1:0] value,
                                         logic [QueryLanes-1:0] flagged);
    for (int lane = 0; lane < QueryLanes; lane++) begin
      if (!flagged[lane] && (value[lane][31] ? value[lane][30:0] != '0 :
                                 value[lane][30:0] > Fp32One[30:0]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // RESCALE
  // ---------------------------------------------------------------------------
  // The value lanes take the rescale from a phase's first beat, so every
  // later beat of the phase must carry the same one.
  logic [QueryLanes-1:0][ShiftW-1:0] phase_shift;
  logic [QueryLanes-1:0] phase_shift_flush;
  logic prob_inside;  // a beat of the phase has gone

  always_ff @(posedge clk) begin
    if (!live) begin
      prob_inside <= 1'b0;
    end else if (prob_take) begin
      prob_inside <= !prob_last;
      if (!prob_inside) begin
        phase_shift <= prob_shift;
        phase_shift_flush <= prob_shift_flush;
      end
    end
  end

  a_shift_first_beat :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && prob_inside |-> prob_shift == phase_shift &&
      prob_shift_flush == phase_shift_flush)
  else $error("rescale changed after the first beat of a phase");

  a_shift_range :
  assert property (@(posedge clk) disable iff (!live) prob_valid |-> shift_in_range(prob_shift))
  else $error("rescale shift beyond %0d", MaxShift);

  function automatic logic shift_in_range(logic [QueryLanes-1:0][ShiftW-1:0] shift);
    for (int lane = 0; lane < QueryLanes; lane++) if (shift[lane] > ShiftW'(MaxShift)) return 1'b0;
    return 1'b1;
  endfunction

  a_first_tile_flush :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && attention && prob_ticket.first_tile && !prob_ticket.drain_only |->
      prob_shift_flush == '1)
  else $error("first tile of a head keeps an old accumulator");

  // ---------------------------------------------------------------------------
  // RUNNING MAX
  // ---------------------------------------------------------------------------
  a_max_rises :
  assert property (@(posedge clk) disable iff (!live) prep_done && prep_owns_state |-> max_kept(
      k_new, k_old, seen_old
  ))
  else $error("running max fell");

  a_max_integral :
  assert property (@(posedge clk) disable iff (!live) prep_done && prep_owns_state |-> all_integral(
      k_new
  ))
  else $error("running max is not an integer");

  function automatic logic max_kept(fp32_t [QueryLanes-1:0] k_next, fp32_t k_prev[QueryLanes],
                                    logic [QueryLanes-1:0] seen);
    for (int lane = 0; lane < QueryLanes; lane++) begin
      if (seen[lane] && order_key(k_next[lane]) < order_key(k_prev[lane])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic all_integral(fp32_t [QueryLanes-1:0] value);
    for (int lane = 0; lane < QueryLanes; lane++) if (!is_integral(value[lane][30:0])) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // RUNNING SUM
  // ---------------------------------------------------------------------------
  // The checker counts the unmasked tokens of each group over the head from
  // the probability stream and holds the final sum to them.
  logic [MaxGroups-1:0][StreamW-1:0] unmasked;
  logic [StreamW-1:0] unmasked_now;
  logic [GroupW-1:0] prob_group;
  logic final_beat;

  assign prob_group = prob_ticket.group;
  assign final_beat = prob_valid && prob_last && prob_ticket.last_tile && !prob_ticket.drain_only;
  assign unmasked_now = (prob_ticket.first_tile && !prob_inside ? '0 : unmasked[prob_group]) +
      StreamW'(prob_token_valid && !prob_mask);

  always_ff @(posedge clk) begin
    if (!live) begin
      unmasked <= '0;
    end else if (prob_take && !prob_ticket.drain_only) begin
      unmasked[prob_group] <= unmasked_now;
    end
  end

  a_sum_only_at_end :
  assert property (@(posedge clk) disable iff (!live)
      prob_valid && !(prob_last && prob_ticket.last_tile && !prob_ticket.drain_only) |->
      prob_sum == '0)
  else $error("running sum sent before the head's last beat");

  a_sum_mean :
  assert property (@(posedge clk) disable iff (!live)
      final_beat && pool_mean |-> prob_sum == {QueryLanes{count_to_fp32(
      unmasked_now
  )}})
  else $error("pooled mean sum differs from the count of unmasked rows");

  a_sum_pooled :
  assert property (@(posedge clk) disable iff (!live)
      final_beat && !attention && !pool_mean |->
      prob_sum == {QueryLanes{(unmasked_now != '0) ? Fp32One : 32'h0}})
  else $error("pooled sum or max total other than 1.0 or 0");

  a_sum_attention :
  assert property (@(posedge clk) disable iff (!live)
      final_beat && attention && !nan_propagate |->
      sum_floor_kept(
      prob_sum, unmasked_now != '0, prob_qflag_input | prob_qflag_result
  ))
  else $error("running sum zero with a token counted, or below one half, or nonzero without one");

  function automatic logic sum_floor_kept(fp32_t [QueryLanes-1:0] total, logic any_token,
                                          logic [QueryLanes-1:0] flagged);
    for (int lane = 0; lane < QueryLanes; lane++) begin
      if (!any_token && total[lane] != '0) return 1'b0;
      if (any_token && !flagged[lane] && (total[lane][31] || total[lane] < SumFloor)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // IDLE
  // ---------------------------------------------------------------------------
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !prob_valid)
  else $error("softmax idle with a beat pending");

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> ##[1:FlushCycles] idle)
  else $error("softmax not idle %0d cycles after a flush", FlushCycles);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {prob_valid, prob_token_valid, score_ready, idle}
  ))
  else $error("softmax control output unknown");

endmodule

bind gxa_softmax gxa_softmax_chk #(
    .ShiftW(ShiftW)
) u_softmax_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (flush),
    .idle              (idle),
    .mode              (job_desc.mode),
    .nan_propagate     (job_desc.nan_propagate),
    .score_valid       (score_in.valid),
    .score_ready       (score_in.ready),
    .score_ticket      (score_in.ticket),
    .score_token_valid (score_in.token_valid),
    .score_token       (score_in.token),
    .score_last        (score_in.last),
    .score_mask        (score_in.mask),
    .score             (score_in.score),
    .score_qflag_input (score_in.qflag_input),
    .score_qflag_result(score_in.qflag_result),
    .prob_valid        (prob_out.valid),
    .prob_ready        (prob_out.ready),
    .prob_ticket       (prob_out.ticket),
    .prob_token_valid  (prob_out.token_valid),
    .prob_token        (prob_out.token),
    .prob_last         (prob_out.last),
    .prob_mask         (prob_out.mask),
    .prob              (prob_out.prob),
    .prob_shift        (prob_out.shift),
    .prob_shift_flush  (prob_out.shift_flush),
    .prob_sum          (prob_out.sum),
    .prob_qflag_input  (prob_out.qflag_input),
    .prob_qflag_result (prob_out.qflag_result),
    .prep_done         (prep_done),
    .prep_owns_state   (prep_owns_state),
    .seen_old          (seen_old),
    .k_new             (k_new_held),
    .k_old             (k_state[prep_meta.ticket.group])
);
