// Job sequencer: dispatch, compute tickets, end of job and the job result.
module gxa_sequencer
  import gxa_pkg::*;
#(
    parameter int unsigned IdleUnits = 8,
    parameter int unsigned TicketDepth = 4,
    localparam int unsigned ReadPorts = 2,
    localparam int unsigned StreamW = 16
) (
    input logic clk,
    input logic rst_n,

    // JOBS AND RESULTS
    gxa_job_if.sink job,
    input logic [JobSlots-1:0] room,  // completion queue can take the slot's record
    input logic [JobSlots-1:0] abort_mask,  // slot named by an abort
    gxa_result_if.source job_result,

    // JOB BROADCAST
    output logic                  job_start,
    output desc_t                 job_desc,
    output logic  [ JobSlotW-1:0] job_slot,
    output logic                  flush,
    output logic                  job_decided,  // ending status of the running job fixed
    input  logic  [IdleUnits-1:0] unit_idle,

    // GATHER
    input logic               stream_valid,       // pulse, once a job
    input logic [StreamW-1:0] stream_tokens,      // tokens of each pass's stream
    input logic [       15:0] gather_masked_nbrs,

    // TICKETS
    gxa_ticket_if.source tickets,

    // SCORE ARRAY
    input logic [        15:0] scale_masked_nbrs,
    input logic [        31:0] masked_rows,
    input logic [MaxHeads-1:0] no_context,

    // JOB FLAGS, each a pulse or a level cleared at job_start
    input logic       row_nonfinite,  // unmasked token with a non-finite key or value
    input logic       query_nonfinite,
    input logic       result_nonfinite,
    input logic       query_error,
    input logic [7:0] query_error_detail,

    // WRITE MASTER
    input logic       writes_done,      // the job's last data write is acknowledged
    input logic       write_error,
    input logic [1:0] write_error_resp,

    // READ PORTS
    input  rd_tag_t [ReadPorts-1:0]               timeout_tag,
    input  logic    [ReadPorts-1:0]               timeout_valid,
    input  logic    [ReadPorts-1:0][JobSlots-1:0] slot_busy,
    output logic    [ JobSlots-1:0]               drop_slot
);

  typedef enum logic [2:0] {
    StateIdle,
    StateStream,
    StateIssue,
    StateFinish,
    StateDrain,
    StatePost
  } state_e;

  state_e state_q;

  // JOB REGISTERS
  desc_t desc_q;
  logic [JobSlotW-1:0] slot_q;
  logic [31:0] seq_q;
  logic [15:0] ring_index_q;
  logic start_q;
  logic flush_q;
  logic [JobSlots-1:0] drop_q;

  // LOOP BOUNDS
  logic [HeadW-1:0] heads_last_q;  // last pass
  logic [GroupW-1:0] groups_last_q;
  logic [TileW-1:0] tiles_last_q;
  logic [TokenCountW-1:0] last_tokens_q;
  logic empty_q;  // no tokens in any pass

  // LOOP COUNTERS
  logic [HeadW-1:0] head_q;  // pass
  logic [TileW-1:0] tile_q;
  logic [GroupW-1:0] group_q;
  logic drain_q;  // next ticket is the pass's drain-only ticket
  logic buf_q;

  // JOB FLAGS
  logic input_nonfinite_q;
  logic result_nonfinite_q;
  logic writes_done_q;
  logic write_error_q;
  logic [1:0] write_error_resp_q;

  // END OF JOB
  status_e end_status_q;
  logic [7:0] end_detail_q;
  job_result_t result_q;

  logic all_idle;
  logic take_aborted;
  logic take_run;
  logic live;
  logic [ReadPorts-1:0] timeout_hit;
  logic end_now;
  logic finish_now;
  status_e end_status;
  logic [7:0] end_detail;
  logic slot_drained;
  logic fifo_in_valid;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic ticket_open;
  logic [$clog2(TicketDepth+1)-1:0] fifo_count;
  ticket_t gen_ticket;
  logic at_last_group;
  logic at_last_tile;
  logic at_last_head;
  logic push;
  job_result_t run_result;
  job_result_t aborted_result;
  logic [StreamW-1:0] tokens_minus_one;

  // DISPATCH
  assign all_idle = &unit_idle;
  assign take_aborted = (state_q == StateIdle) && job.valid && abort_mask[job.slot];
  assign take_run = (state_q == StateIdle) && job.valid && !abort_mask[job.slot]
                    && room[job.slot] && all_idle;
  assign job.ready = take_aborted || take_run;

  assign job_start = start_q;
  assign job_desc = desc_q;
  assign job_slot = slot_q;
  assign flush = flush_q;
  assign drop_slot = drop_q;

  // ENDING EVENTS
  // Inputs are ignored in the job_start cycle, because a level left from the
  // previous job is only cleared by the units at that edge.
  assign live = (state_q inside {StateStream, StateIssue, StateFinish}) && !start_q;

  for (genvar p = 0; p < ReadPorts; p++) begin : g_timeout
    assign timeout_hit[p] = timeout_valid[p] && (timeout_tag[p].client != ClientDesc)
                            && (timeout_tag[p].slot == slot_q);
  end

  assign end_now = live && (abort_mask[slot_q] || (|timeout_hit) || query_error);
  assign finish_now = (state_q == StateFinish) && writes_done_q && all_idle && (fifo_count == '0);

  // An abort in this cycle misses, so an abort that did hit has already
  // reached abort_mask and turned a normal end into end_now.
  assign job_decided = end_now || finish_now;

  // ABORTED beats TIMEOUT beats QUERY_READ_ERROR in the same cycle
  always_comb begin
    end_status = StatusQueryReadError;
    end_detail = query_error_detail;
    if (abort_mask[slot_q]) begin
      end_status = StatusAborted;
      end_detail = '0;
    end else if (|timeout_hit) begin
      end_status = StatusTimeout;
      end_detail = timeout_hit[0] ? 8'd0 : 8'd1;
    end
  end

  always_comb begin
    slot_drained = 1'b1;
    for (int p = 0; p < ReadPorts; p++) begin
      if (slot_busy[p][slot_q]) slot_drained = 1'b0;
    end
  end

  // TICKET GENERATION
  assign at_last_group = empty_q || (group_q == groups_last_q);
  assign at_last_tile  = (tile_q == tiles_last_q);
  assign at_last_head  = (head_q == heads_last_q);

  always_comb begin
    gen_ticket = '0;
    gen_ticket.slot = slot_q;
    gen_ticket.head = head_q;
    gen_ticket.last_head = at_last_head;
    if (drain_q) begin
      gen_ticket.drain_only = 1'b1;
    end else begin
      gen_ticket.tile  = tile_q;
      gen_ticket.group = group_q;
      if (empty_q) gen_ticket.tokens = '0;
      else if (at_last_tile) gen_ticket.tokens = last_tokens_q;
      else gen_ticket.tokens = TokenCountW'(TileTokens);
      gen_ticket.first_tile = (tile_q == '0);
      gen_ticket.last_tile  = at_last_tile;
      gen_ticket.last_group = at_last_group;
      gen_ticket.tile_buf   = buf_q;
    end
  end

  assign fifo_in_valid = (state_q == StateIssue);
  assign push = fifo_in_valid && fifo_in_ready;

  // Once the job ends, valid drops without a handshake and the queue is
  // emptied in the drain. Every unit drops its tickets of the job at flush.
  assign ticket_open = (state_q == StateIssue) || (state_q == StateFinish);
  assign tickets.valid = fifo_out_valid && ticket_open;
  assign fifo_out_ready = ticket_open ? tickets.ready : 1'b1;

  gxa_fifo #(
      .Width($bits(ticket_t)),
      .Depth(TicketDepth)
  ) u_ticket_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (gen_ticket),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (tickets.ticket),
      .count    (fifo_count)
  );

  // RESULT
  always_comb begin
    run_result = '0;
    run_result.seq = seq_q;
    run_result.ring_index = ring_index_q;
    run_result.tag = desc_q.tag;
    run_result.no_context_mask = 16'(no_context);
    run_result.masked_neighbors = gather_masked_nbrs + scale_masked_nbrs;
    run_result.masked_rows = masked_rows;
    if (state_q == StateDrain) begin
      run_result.status = end_status_q;
      run_result.detail = end_detail_q;
    end else if (write_error_q) begin
      run_result.status = StatusWriteError;
      run_result.detail = {6'd0, write_error_resp_q};
    end else if (input_nonfinite_q) begin
      run_result.status = StatusNonfiniteInput;
    end else if (result_nonfinite_q) begin
      run_result.status = StatusNonfiniteResult;
    end else if (|no_context) begin
      run_result.status = StatusNoContext;
    end else begin
      run_result.status = StatusOk;
    end
  end

  // a job named by an abort before it starts issues nothing
  always_comb begin
    aborted_result = '0;
    aborted_result.seq = job.seq;
    aborted_result.ring_index = job.ring_index;
    aborted_result.tag = job.desc.tag;
    aborted_result.status = StatusAborted;
  end

  assign job_result.valid  = (state_q == StatePost);
  assign job_result.slot   = slot_q;
  assign job_result.result = result_q;

  assign tokens_minus_one  = stream_tokens - StreamW'(1);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StateIdle;
      desc_q <= '0;
      slot_q <= '0;
      seq_q <= '0;
      ring_index_q <= '0;
      start_q <= 1'b0;
      flush_q <= 1'b0;
      drop_q <= '0;
      heads_last_q <= '0;
      groups_last_q <= '0;
      tiles_last_q <= '0;
      last_tokens_q <= '0;
      empty_q <= 1'b0;
      head_q <= '0;
      tile_q <= '0;
      group_q <= '0;
      drain_q <= 1'b0;
      buf_q <= 1'b0;
      input_nonfinite_q <= 1'b0;
      result_nonfinite_q <= 1'b0;
      writes_done_q <= 1'b0;
      write_error_q <= 1'b0;
      write_error_resp_q <= '0;
      end_status_q <= StatusOk;
      end_detail_q <= '0;
      result_q <= '0;
    end else begin
      start_q <= 1'b0;
      flush_q <= 1'b0;

      // take a job
      if (job.valid && job.ready) begin
        desc_q <= job.desc;
        slot_q <= job.slot;
        seq_q <= job.seq;
        ring_index_q <= job.ring_index;
        head_q <= '0;
        tile_q <= '0;
        group_q <= '0;
        drain_q <= 1'b0;
        buf_q <= 1'b0;
        heads_last_q <= HeadW'(job.desc.pass_count - 5'd1);
        groups_last_q <= (job.desc.mode == ModeAttention)
            ? GroupW'((job.desc.pass_rows - 8'd1) >> QueryLaneW) : '0;
        input_nonfinite_q <= 1'b0;
        result_nonfinite_q <= 1'b0;
        writes_done_q <= 1'b0;
        write_error_q <= 1'b0;
        write_error_resp_q <= '0;
      end

      // sticky job flags
      if (live) begin
        if (row_nonfinite || query_nonfinite) input_nonfinite_q <= 1'b1;
        if (result_nonfinite) result_nonfinite_q <= 1'b1;
        if (writes_done) writes_done_q <= 1'b1;
        if (write_error && !write_error_q) begin
          write_error_q <= 1'b1;
          write_error_resp_q <= write_error_resp;
        end
      end

      // advance the loops, group fastest, then tile, then pass
      if (push) begin
        if (drain_q) begin
          drain_q <= 1'b0;
          head_q  <= head_q + 1'b1;
          tile_q  <= '0;
          group_q <= '0;
        end else if (at_last_group) begin
          group_q <= '0;
          if (!empty_q) buf_q <= !buf_q;
          if (at_last_tile) drain_q <= 1'b1;
          else tile_q <= tile_q + 1'b1;
        end else begin
          group_q <= group_q + 1'b1;
        end
      end

      case (state_q)
        StateIdle: begin
          if (take_run) begin
            start_q <= 1'b1;
            state_q <= StateStream;
          end else if (take_aborted) begin
            result_q <= aborted_result;
            state_q  <= StatePost;
          end
        end

        StateStream: begin
          if (!start_q && stream_valid) begin
            empty_q <= (stream_tokens == '0);
            tiles_last_q <= TileW'(tokens_minus_one >> TokenW);
            last_tokens_q <= TokenCountW'(tokens_minus_one[TokenW-1:0]) + TokenCountW'(1);
            if (stream_tokens == '0) begin
              tiles_last_q  <= '0;
              last_tokens_q <= '0;
            end
            state_q <= StateIssue;
          end
        end

        StateIssue: begin
          if (push && drain_q && at_last_head) state_q <= StateFinish;
        end

        StateFinish: begin
          if (finish_now) begin
            result_q <= run_result;
            state_q  <= StatePost;
          end
        end

        StateDrain: begin
          if (!flush_q && all_idle && slot_drained && (fifo_count == '0)) begin
            result_q <= run_result;
            state_q  <= StatePost;
          end
        end

        StatePost: begin
          if (job_result.ready) begin
            drop_q  <= '0;
            state_q <= StateIdle;
          end
        end

        default: state_q <= StateIdle;
      endcase

      // end of job, overriding the step above
      if (end_now) begin
        flush_q <= 1'b1;
        drop_q <= JobSlots'(1) << slot_q;
        end_status_q <= end_status;
        end_detail_q <= end_detail;
        state_q <= StateDrain;
      end
    end
  end

endmodule
