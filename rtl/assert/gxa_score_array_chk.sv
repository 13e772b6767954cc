// Handshake, ticket order, read and release rules of gxa_score_array, bound into every instance.
module gxa_score_array_chk
  import gxa_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic job_start,
    input logic attention,
    input logic idle,

    // TICKETS IN
    input logic    ticket_valid,
    input logic    ticket_ready,
    input ticket_t ticket,

    // SCORES OUT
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

    // QUERY BUFFER
    input logic [  MaxGroups-1:0] query_loaded,
    input logic                   query_rd_en,
    input logic [     GroupW-1:0] query_rd_group,
    input logic                   query_release_en,
    input logic [     GroupW-1:0] query_release_group,
    input logic                   load_valid,
    input logic                   load_drain_only,
    input logic [TokenCountW-1:0] load_tokens,

    // TILE BUFFER
    input logic                   key_rd_en,
    input logic                   key_rd_buf,
    input logic [     TokenW-1:0] key_rd_token,
    input logic                   key_release_en,
    input logic                   key_release_buf,
    input logic [     TokenW-1:0] key_release_token,
    input logic [            1:0] key_landed,
    input logic                   value_rd_en,
    input logic                   value_rd_buf,
    input logic [     TokenW-1:0] value_rd_token,
    input logic                   value_release_en,
    input logic [            1:0] value_landed,
    input logic                   compute_valid,
    input logic                   compute_drain_only,
    input logic [TokenCountW-1:0] compute_tokens,
    input logic                   compute_buf,

    // COUNTS
    input logic [31:0] masked_rows,
    input logic [15:0] masked_neighbors
);

  localparam int unsigned OrderDepth = 32;  // tickets inside the array at once, with room
  localparam int unsigned OrderW = $clog2(OrderDepth);
  localparam int unsigned FlushCycles = 4;

  logic live;
  assign live = rst_n && !flush;

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  // A flush drops both channels, so the rules hold between flushes.
  gxa_handshake_chk #(
      .Width($bits(ticket_t))
  ) u_ticket_hs (
      .clk    (clk),
      .rst_n  (live),
      .flush  (flush),
      .valid  (ticket_valid),
      .ready  (ticket_ready),
      .payload(ticket)
  );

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

  // ---------------------------------------------------------------------------
  // TICKET ORDER AND PHASE SHAPE
  // ---------------------------------------------------------------------------
  ticket_t order_ticket[OrderDepth];
  logic [OrderW-1:0] order_head;
  logic [OrderW-1:0] order_tail;
  logic [OrderW:0] order_count;
  logic [TokenCountW-1:0] phase_tokens;  // token beats of the phase so far
  logic ticket_take;
  logic score_take;
  ticket_t order_front;
  logic [TokenCountW-1:0] front_tokens;

  assign ticket_take  = ticket_valid && ticket_ready;
  assign score_take   = score_valid && score_ready;
  assign order_front  = order_ticket[order_head];
  assign front_tokens = order_front.drain_only ? '0 : order_front.tokens;

  always_ff @(posedge clk) begin
    if (!live) begin
      order_head   <= '0;
      order_tail   <= '0;
      order_count  <= '0;
      phase_tokens <= '0;
    end else begin
      if (ticket_take) begin
        order_ticket[order_tail] <= ticket;
        order_tail <= order_tail + 1'b1;
      end
      if (score_take && score_last) order_head <= order_head + 1'b1;
      order_count <= order_count + (OrderW + 1)'(ticket_take) -
          (OrderW + 1)'(score_take && score_last);
      if (score_take) begin
        phase_tokens <= score_last ? '0 : phase_tokens + TokenCountW'(score_token_valid);
      end
    end
  end

  a_order_room :
  assert property (@(posedge clk) disable iff (!live) order_count < (OrderW + 1)'(OrderDepth))
  else $error("more tickets in the score array than the checker tracks");

  a_beat_has_ticket :
  assert property (@(posedge clk) disable iff (!live) score_valid |-> order_count != '0)
  else $error("score beat without an accepted ticket");

  a_ticket_order :
  assert property (@(posedge clk) disable iff (!live) score_valid |-> score_ticket == order_front)
  else $error("score beat carries a ticket out of order");

  a_token_in_order :
  assert property (@(posedge clk) disable iff (!live)
      score_valid && score_token_valid |-> TokenCountW'(score_token) == phase_tokens)
  else $error("score tokens out of order within a phase");

  a_tokens_per_phase :
  assert property (@(posedge clk) disable iff (!live)
      score_valid && score_last |-> phase_tokens + TokenCountW'(score_token_valid) == front_tokens)
  else $error("phase ended with a token count other than its ticket's");

  a_no_token_past_count :
  assert property (@(posedge clk) disable iff (!live)
      score_valid && !score_last |-> score_token_valid &&
      phase_tokens + 1'b1 < front_tokens)
  else $error("phase has a beat past its ticket's token count");

  a_empty_beat :
  assert property (@(posedge clk) disable iff (!live)
      score_valid && !score_token_valid |-> score_last && score_mask && front_tokens == '0)
  else $error("beat without a token is not the single last beat of an empty phase");

  // ---------------------------------------------------------------------------
  // MODES AND FLAGS
  // ---------------------------------------------------------------------------
  a_pooled_scores :
  assert property (@(posedge clk) disable iff (!live)
      score_valid && !attention |-> score == '0 && score_qflag_input == '0 &&
      score_qflag_result == '0)
  else $error("pooled beat with a score or a query flag");

  a_empty_flags :
  assert property (@(posedge clk) disable iff (!live)
      score_valid && !score_token_valid |-> score == '0 && score_qflag_input == '0)
  else $error("empty phase beat with a score or an input flag");

  // ---------------------------------------------------------------------------
  // QUERY READS AND RELEASES
  // ---------------------------------------------------------------------------
  // A zero-token or drain-only ticket loads no queries, because the gather
  // loads a head's query groups only when the head has tokens.
  a_query_read_needed :
  assert property (@(posedge clk) disable iff (!live)
      query_rd_en |-> attention && load_valid && !load_drain_only && load_tokens != '0)
  else $error("queries read for a pooled, drain-only or zero-token ticket");

  a_query_loaded :
  assert property (@(posedge clk) disable iff (!live) query_rd_en |-> query_loaded[query_rd_group])
  else $error("query group read before it was loaded");

  logic [MaxGroups-1:0] query_read;  // group read since its last release

  always_ff @(posedge clk) begin
    if (!live) begin
      query_read <= '0;
    end else begin
      if (query_release_en) query_read[query_release_group] <= 1'b0;
      if (query_rd_en) query_read[query_rd_group] <= 1'b1;
    end
  end

  a_query_release_read :
  assert property (@(posedge clk) disable iff (!live)
      query_release_en |-> query_read[query_release_group])
  else $error("query group released without having been read");

  a_query_release_pooled :
  assert property (@(posedge clk) disable iff (!live) !attention |-> !query_release_en)
  else $error("query group released in a pooled job");

  // ---------------------------------------------------------------------------
  // TILE READS AND RELEASES
  // ---------------------------------------------------------------------------
  a_key_rd_landed :
  assert property (@(posedge clk) disable iff (!live)
      key_rd_en |-> attention && key_landed[key_rd_buf] && value_landed[key_rd_buf])
  else $error("key row read before both halves of its tile landed");

  a_value_rd_landed :
  assert property (@(posedge clk) disable iff (!live) value_rd_en |-> value_landed[value_rd_buf])
  else $error("value side band read before the value half landed");

  a_rows_together :
  assert property (@(posedge clk) disable iff (!live)
      key_rd_en |-> value_rd_en && value_rd_buf == key_rd_buf && value_rd_token == key_rd_token)
  else $error("key and value side band reads differ");

  a_value_with_key :
  assert property (@(posedge clk) disable iff (!live) attention && value_rd_en |-> key_rd_en)
  else $error("value side band read without its key row");

  a_rd_in_ticket :
  assert property (@(posedge clk) disable iff (!live)
      value_rd_en |-> compute_valid && !compute_drain_only &&
      TokenCountW'(value_rd_token) < compute_tokens && value_rd_buf == compute_buf)
  else $error("tile row read outside its ticket's tokens or buffer");

  a_no_value_release :
  assert property (@(posedge clk) disable iff (!live) !value_release_en)
  else $error("score array released a value row");

  logic [1:0][TileTokens-1:0] key_read;  // row read since its last release

  always_ff @(posedge clk) begin
    if (!live) begin
      key_read <= '0;
    end else begin
      if (key_release_en) key_read[key_release_buf][key_release_token] <= 1'b0;
      if (key_rd_en) key_read[key_rd_buf][key_rd_token] <= 1'b1;
    end
  end

  a_key_release_read :
  assert property (@(posedge clk) disable iff (!live)
      key_release_en |-> key_read[key_release_buf][key_release_token])
  else $error("key row released without having been read");

  // ---------------------------------------------------------------------------
  // COUNTS AND IDLE
  // ---------------------------------------------------------------------------
  a_counts_grow :
  assert property (@(posedge clk) disable iff (!rst_n) !job_start |=> masked_rows >= $past(
      masked_rows
  ) && masked_neighbors >= $past(
      masked_neighbors
  ))
  else $error("masked counts fell within a job");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !score_valid && !load_valid && !compute_valid)
  else $error("score array idle with work inside");

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> ##[1:FlushCycles] idle)
  else $error("score array not idle %0d cycles after a flush", FlushCycles);

  // ---------------------------------------------------------------------------
  // CONTROL OUTPUTS AFTER RESET
  // ---------------------------------------------------------------------------
  // From a random start state, an unreset control flop shows up as an unknown
  // or a value other than the reset value.
  logic [9:0] control_outputs;

  assign control_outputs = {
    score_valid,
    score_token_valid,
    ticket_ready,
    idle,
    query_rd_en,
    query_release_en,
    key_rd_en,
    key_release_en,
    value_rd_en,
    value_release_en
  };

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(control_outputs))
  else $error("score array control output unknown: %b", control_outputs);

  a_control_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rst_n
  ) |-> !score_valid && !score_token_valid && idle && !query_rd_en && !query_release_en &&
      !key_rd_en && !key_release_en && !value_rd_en)
  else $error("score array control output not at its reset value after reset");

endmodule

bind gxa_score_array gxa_score_array_chk u_score_array_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .flush              (flush),
    .job_start          (job_start),
    .attention          (attention),
    .idle               (idle),
    .ticket_valid       (ticket_in.valid),
    .ticket_ready       (ticket_in.ready),
    .ticket             (ticket_in.ticket),
    .score_valid        (score_out.valid),
    .score_ready        (score_out.ready),
    .score_ticket       (score_out.ticket),
    .score_token_valid  (score_out.token_valid),
    .score_token        (score_out.token),
    .score_last         (score_out.last),
    .score_mask         (score_out.mask),
    .score              (score_out.score),
    .score_qflag_input  (score_out.qflag_input),
    .score_qflag_result (score_out.qflag_result),
    .query_loaded       (query_rd.loaded),
    .query_rd_en        (query_rd.rd_en),
    .query_rd_group     (query_rd.rd_group),
    .query_release_en   (query_rd.release_en),
    .query_release_group(query_rd.release_group),
    .load_valid         (load_valid),
    .load_drain_only    (load_ticket.drain_only),
    .load_tokens        (load_ticket.tokens),
    .key_rd_en          (key_rd.rd_en),
    .key_rd_buf         (key_rd.rd_buf),
    .key_rd_token       (key_rd.rd_token),
    .key_release_en     (key_rd.release_en),
    .key_release_buf    (key_rd.release_buf),
    .key_release_token  (key_rd.release_token),
    .key_landed         (key_rd.landed),
    .value_rd_en        (value_rd.rd_en),
    .value_rd_buf       (value_rd.rd_buf),
    .value_rd_token     (value_rd.rd_token),
    .value_release_en   (value_rd.release_en),
    .value_landed       (value_rd.landed),
    .compute_valid      (compute_valid),
    .compute_drain_only (compute_ticket.drain_only),
    .compute_tokens     (compute_ticket.tokens),
    .compute_buf        (compute_ticket.tile_buf),
    .masked_rows        (masked_rows),
    .masked_neighbors   (masked_neighbors)
);
