// Named cover points, bound into the units that see each event.

// ---------------------------------------------------------------------------
// TOP LEVEL
// ---------------------------------------------------------------------------
module gxa_cover_points (
    input logic clk,
    input logic rst_n,
    input logic abort_flush,  // flush of the running job after an abort
    input logic port0_full,
    input logic port1_full
);

  cp_abort_ports_full :
  cover property (@(posedge clk) disable iff (!rst_n) abort_flush && port0_full && port1_full);

endmodule

// ---------------------------------------------------------------------------
// READ PORT
// ---------------------------------------------------------------------------
module gxa_cover_read_port (
    input logic clk,
    input logic rst_n,
    input logic port_full,        // every reorder slot holds a burst
    input logic dropping,         // a slot of the port is being dropped
    input logic error_last_beat,  // bad beat closing a burst of two or more beats
    input logic wait_timeout,
    input logic all_held,         // every ID waits for a late response
    input logic late_beat,        // beat on a held ID
    input logic stray_beat
);

  cp_port_full :
  cover property (@(posedge clk) disable iff (!rst_n) port_full);
  cp_drop_port_full :
  cover property (@(posedge clk) disable iff (!rst_n) dropping && port_full);
  cp_error_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n) error_last_beat);
  cp_timeout_all_held :
  cover property (@(posedge clk) disable iff (!rst_n) wait_timeout && all_held);
  cp_late_beat_held :
  cover property (@(posedge clk) disable iff (!rst_n) late_beat);
  cp_stray_beat :
  cover property (@(posedge clk) disable iff (!rst_n) stray_beat);

endmodule

// ---------------------------------------------------------------------------
// COMPLETION QUEUE
// ---------------------------------------------------------------------------
module gxa_cover_completion
  import gxa_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       cpl_full,
    input logic       queue_full,
    input logic       record_take,
    input logic [7:0] record_status
);

  cp_cpl_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_full);
  cp_cpl_ring_and_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_full && queue_full);

  // RECORD STATUS
  cp_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) record_take && record_status == StatusOk);
  cp_status_no_context :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_take && record_status == StatusNoContext);
  cp_status_nonfinite_result :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_take && record_status == StatusNonfiniteResult);
  cp_status_nonfinite_input :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_take && record_status == StatusNonfiniteInput);
  cp_status_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_take && record_status == StatusWriteError);
  cp_status_query_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_take && record_status == StatusQueryReadError);
  cp_status_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_take && record_status == StatusTimeout);
  cp_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_take && record_status == StatusAborted);
  cp_status_desc_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_take && record_status == StatusDescInvalid);
  cp_status_desc_read_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_take && record_status == StatusDescReadError);

endmodule

// ---------------------------------------------------------------------------
// SEQUENCER
// ---------------------------------------------------------------------------
module gxa_cover_sequencer (
    input logic        clk,
    input logic        rst_n,
    input logic        end_now,
    input logic        aborted,
    input logic        timed_out,
    input logic        abort_before_start,
    input logic        stream_valid,
    input logic [15:0] stream_tokens,
    input logic        job_start,
    input logic [ 3:0] group_size_m1,
    input logic [ 4:0] pass_heads
);

  cp_abort_running :
  cover property (@(posedge clk) disable iff (!rst_n) end_now && aborted);
  cp_abort_before_start :
  cover property (@(posedge clk) disable iff (!rst_n) abort_before_start);
  cp_timeout_running :
  cover property (@(posedge clk) disable iff (!rst_n) end_now && timed_out && !aborted);
  cp_abort_timeout_tie :
  cover property (@(posedge clk) disable iff (!rst_n) end_now && timed_out && aborted);
  cp_empty_stream :
  cover property (@(posedge clk) disable iff (!rst_n) stream_valid && stream_tokens == '0);

  // GROUPED JOBS
  cp_pass_heads_below_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_start && group_size_m1 != '0 && pass_heads < 5'(group_size_m1) + 5'd1);
  cp_group_size_16 :
  cover property (@(posedge clk) disable iff (!rst_n) job_start && group_size_m1 == 4'hf);

endmodule

// ---------------------------------------------------------------------------
// GATHER
// ---------------------------------------------------------------------------
module gxa_cover_gather
  import gxa_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                list_take,
    input logic [        31:0] list_beat,
    input logic [AxiDataW-1:0] list_data,
    input logic [        31:0] table_bound,
    input logic [         7:0] nbr_count
);

  logic index_at_bound;

  always_comb begin
    index_at_bound = 1'b0;
    for (int entry = 0; entry < NbrPerBeat; entry++) begin
      if (list_beat * NbrPerBeat + entry < 32'(nbr_count) &&
          list_data[entry*64+:32] == table_bound) begin
        index_at_bound = 1'b1;
      end
    end
  end

  cp_index_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n) list_take && index_at_bound);

endmodule

// ---------------------------------------------------------------------------
// GATHER ROW WALK
// ---------------------------------------------------------------------------
module gxa_cover_gather_rows (
    input logic clk,
    input logic rst_n,
    input logic kv_reread  // a pass starts on a key/value head read by an earlier pass
);

  cp_kv_head_reread :
  cover property (@(posedge clk) disable iff (!rst_n) kv_reread);

endmodule

// ---------------------------------------------------------------------------
// SCORE ARRAY
// ---------------------------------------------------------------------------
module gxa_cover_score_array (
    input logic clk,
    input logic rst_n,
    input logic spans_heads  // a group with tokens holds rows of two query heads
);

  cp_group_spans_heads :
  cover property (@(posedge clk) disable iff (!rst_n) spans_heads);

endmodule

// ---------------------------------------------------------------------------
// DEQUANT
// ---------------------------------------------------------------------------
module gxa_cover_dequant
  import gxa_pkg::*;
#(
    localparam int unsigned ByteLanes = AxiDataW / 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    row_beat,         // a good row beat leaves stage A
    input kv_fmt_e                 kv_fmt,
    input logic    [ AxiDataW-1:0] data,
    input logic    [ByteLanes-1:0] lane_used,
    input logic                    passed_nonfinite  // a row kept under the NaN policy
);

  logic e4m3_nan;
  logic e5m2_nan;
  logic e5m2_inf;

  always_comb begin
    e4m3_nan = 1'b0;
    e5m2_nan = 1'b0;
    e5m2_inf = 1'b0;
    for (int lane = 0; lane < ByteLanes; lane++) begin
      if (lane_used[lane]) begin
        if (data[lane*8+:7] == 7'h7f) e4m3_nan = 1'b1;
        if (data[lane*8+2+:5] == 5'h1f && data[lane*8+:2] != '0) e5m2_nan = 1'b1;
        if (data[lane*8+:7] == 7'h7c) e5m2_inf = 1'b1;
      end
    end
  end

  cp_fp8_e4m3_nan :
  cover property (@(posedge clk) disable iff (!rst_n) row_beat && kv_fmt == KvFp8E4m3 && e4m3_nan);
  cp_fp8_e5m2_nan :
  cover property (@(posedge clk) disable iff (!rst_n) row_beat && kv_fmt == KvFp8E5m2 && e5m2_nan);
  cp_fp8_e5m2_inf :
  cover property (@(posedge clk) disable iff (!rst_n) row_beat && kv_fmt == KvFp8E5m2 && e5m2_inf);
  cp_nonfinite_passed :
  cover property (@(posedge clk) disable iff (!rst_n) passed_nonfinite);

endmodule

// ---------------------------------------------------------------------------
// INT8 SCALES
// ---------------------------------------------------------------------------
module gxa_cover_scale_buf
  import gxa_pkg::*;
#(
    localparam int unsigned LaneCount = AxiDataW / 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                check_valid,
    input logic                check_error,
    input logic [         3:0] check_beat,
    input logic [AxiDataW-1:0] check_data,
    input logic [         8:0] chunk_len
);

  logic zero_scale;

  always_comb begin
    zero_scale = 1'b0;
    for (int lane = 0; lane < LaneCount; lane++) begin
      if (32'(check_beat) * LaneCount + lane < 32'(chunk_len) &&
          check_data[lane*32+:31] == '0) begin
        zero_scale = 1'b1;
      end
    end
  end

  cp_int8_zero_scale :
  cover property (@(posedge clk) disable iff (!rst_n) check_valid && !check_error && zero_scale);

endmodule

// ---------------------------------------------------------------------------
// SOFTMAX
// ---------------------------------------------------------------------------
module gxa_cover_softmax (
    input logic       clk,
    input logic       rst_n,
    input logic       phase_done,  // attention phase updates the running max
    input logic       first_tile,
    input logic       last_tile,
    input logic [2:0] group,
    input logic       rose,        // query lane 0 of the group raised its max
    input logic       flushed      // a rise of 256 or more dropped the old sum
);

  // Lane 0 of each group tracks whether every tile after the first raised its
  // max, and how many tiles the pass has had so far (saturating at 3).
  logic [7:0] streak;
  logic [1:0] tiles  [8];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streak <= '0;
      for (int g = 0; g < 8; g++) tiles[g] <= '0;
    end else if (phase_done) begin
      if (first_tile) begin
        streak[group] <= 1'b1;
        tiles[group]  <= 2'd1;
      end else begin
        streak[group] <= streak[group] && rose;
        if (tiles[group] != 2'd3) tiles[group] <= tiles[group] + 2'd1;
      end
    end
  end

  cp_rescale_every_tile :
  cover property (@(posedge clk) disable iff (!rst_n)
      phase_done && last_tile && !first_tile && streak[group] && rose && tiles[group] >= 2'd2);
  cp_rescale_flush :
  cover property (@(posedge clk) disable iff (!rst_n) phase_done && flushed);

endmodule

// ---------------------------------------------------------------------------
// VALUE ACCUMULATOR
// ---------------------------------------------------------------------------
module gxa_cover_value_acc
  import gxa_pkg::*;
#(
    localparam int unsigned SegmentElems = AxiDataW / 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     max_mode,
    input logic                     drain_take,
    input fp32_t [SegmentElems-1:0] acc,
    input fp32_t                    sum
);

  logic negative;

  always_comb begin
    negative = 1'b0;
    for (int elem = 0; elem < SegmentElems; elem++) begin
      if (acc[elem][31] && acc[elem][30:23] != 8'hff && acc[elem][30:0] != '0) negative = 1'b1;
    end
  end

  cp_pooled_max_negative :
  cover property (@(posedge clk) disable iff (!rst_n)
      max_mode && drain_take && sum != '0 && negative);

endmodule

// ---------------------------------------------------------------------------
// WRITE MASTER
// ---------------------------------------------------------------------------
module gxa_cover_write_master (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cnt_dropped_writes
);

  cp_dropped_write :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(cnt_dropped_writes));

endmodule

// ---------------------------------------------------------------------------
// BINDS
// ---------------------------------------------------------------------------
bind gxa_read_port gxa_cover_read_port u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .port_full(used == (SlotW + 1)'(Slots)),
    .dropping(|drop_slot),
    .error_last_beat(land_busy && land_last && id_len[land_id] != '0 && (r_resp_q[1] || r_poison_q)),
    .wait_timeout(wait_timeout),
    .all_held(&id_held),
    .late_beat(land_known && !land_busy),
    .stray_beat(stray_beat)
);

bind gxa_top gxa_cover_points u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .abort_flush(flush && abort_mask[job_slot]),
    .port0_full(32'(u_read_port0.used) == PortSlots),
    .port1_full(32'(u_read_port1.used) == PortSlots)
);

bind gxa_completion gxa_cover_completion u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cpl_full(cpl_full),
    .queue_full(count == CountW'(JobSlots)),
    .record_take(record.valid && record.ready),
    .record_status(record.data[7:0])
);

bind gxa_sequencer gxa_cover_sequencer u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .end_now(end_now),
    .aborted(abort_mask[slot_q]),
    .timed_out(|timeout_hit),
    .abort_before_start(take_aborted),
    .stream_valid(stream_valid),
    .stream_tokens(16'(stream_tokens)),
    .job_start(start_q),
    .group_size_m1(desc_q.group_size_m1),
    .pass_heads(desc_q.pass_heads)
);

bind gxa_gather gxa_cover_gather u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .list_take(list_take),
    .list_beat(32'(list_beat)),
    .list_data(nbr_beat.beat.data),
    .table_bound(job_desc.table_bound),
    .nbr_count(job_desc.nbr_count)
);

bind gxa_gather_rows gxa_cover_gather_rows u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .kv_reread(walk_push && walk_left == nbr_active && walk_group_pass != '0)
);

// With query rows not a multiple of the group width, the group that holds the
// first row of the second head of a pass also holds the last row of the first.
bind gxa_score_array gxa_cover_score_array u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .spans_heads(ticket_in.valid && ticket_in.ready && attention &&
                 !ticket_in.ticket.drain_only && ticket_in.ticket.tokens != '0 &&
                 job_desc.pass_heads > 5'd1 && job_desc.query_count[QueryLaneW-1:0] != '0 &&
                 8'(ticket_in.ticket.group) == (job_desc.query_count >> QueryLaneW))
);

bind gxa_dequant gxa_cover_dequant u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .row_beat(a_valid && a_move && !a_error),
    .kv_fmt(cfg_fmt),
    .data(a_data),
    .lane_used(lane_used),
    .passed_nonfinite(row_done && row_passed_nonfinite)
);

bind gxa_scale_buf gxa_cover_scale_buf u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .check_valid(check_valid),
    .check_error(check_error),
    .check_beat(check_beat),
    .check_data(check_data),
    .chunk_len(chunk_len)
);

bind gxa_softmax gxa_cover_softmax u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .phase_done(prep_done && prep_owns_state),
    .first_tile(prep_meta.ticket.first_tile),
    .last_tile(prep_meta.ticket.last_tile),
    .group(3'(prep_meta.ticket.group)),
    .rose(seen_old[0] && k_new_held[0] != k_state[prep_meta.ticket.group][0]),
    .flushed(|(seen_old & prep_phase.shift_flush))
);

bind gxa_value_acc gxa_cover_value_acc u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .max_mode(max_mode),
    .drain_take(drain.valid && drain.ready),
    .acc(drain.acc),
    .sum(drain.sum)
);

bind gxa_write_master gxa_cover_write_master u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cnt_dropped_writes(cnt_dropped_writes)
);
