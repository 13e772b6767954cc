// Scripted jobs against the sequencer, checking every ticket and every result.
module tb_sequencer;
  import gxa_pkg::*;

  localparam int unsigned IdleUnits = 3;
  localparam int unsigned StreamW = 16;
  localparam int unsigned WatchdogCycles = 2_000_000;

  typedef enum int {
    EndNone,
    EndAbortRunning,
    EndAbortQueued,
    EndAbortNoRoom,
    EndTimeout0,
    EndTimeout1,
    EndQueryError,
    EndAbortAndTimeout,
    EndTimeoutThenAbort,
    EndAbortBeforeStream,
    EndAbortAtFinish,
    EndAbortAtPost,
    EndTimeoutAfterDecided
  } end_kind_e;

  typedef struct {
    int unsigned queries;
    int unsigned heads;
    mode_e       mode;
    int unsigned tokens;
    end_kind_e   end_kind;
    int unsigned end_at;          // tickets accepted before the ending event
    logic [5:0]  flags;           // write error, key row, value row, query, result non-finite, no context
    int unsigned stall;           // percent of cycles the ticket sink stalls
    bit          room_late;       // room arrives only some cycles after the job is offered
    bit          measure_rate;
    bit          stray_timeouts;  // timeouts of a descriptor and of another slot
  } job_cfg_t;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // DUT
  gxa_job_if job ();
  gxa_result_if job_result ();
  gxa_ticket_if tickets ();

  logic [JobSlots-1:0] room;
  logic [JobSlots-1:0] abort_mask;
  logic job_start;
  desc_t job_desc;
  logic [JobSlotW-1:0] job_slot;
  logic flush;
  logic job_decided;
  logic [IdleUnits-1:0] unit_idle;
  logic stream_valid;
  logic [StreamW-1:0] stream_tokens;
  logic [15:0] gather_masked_nbrs;
  logic [15:0] scale_masked_nbrs;
  logic [31:0] masked_rows;
  logic [MaxHeads-1:0] no_context;
  logic row_nonfinite;
  logic query_nonfinite;
  logic result_nonfinite;
  logic query_error;
  logic [7:0] query_error_detail;
  logic writes_done;
  logic write_error;
  logic [1:0] write_error_resp;
  rd_tag_t [1:0] timeout_tag;
  logic [1:0] timeout_valid;
  logic [1:0][JobSlots-1:0] slot_busy;
  logic [JobSlots-1:0] drop_slot;

  gxa_sequencer #(
      .IdleUnits(IdleUnits)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job               (job),
      .room              (room),
      .abort_mask        (abort_mask),
      .job_result        (job_result),
      .job_start         (job_start),
      .job_desc          (job_desc),
      .job_slot          (job_slot),
      .flush             (flush),
      .job_decided       (job_decided),
      .unit_idle         (unit_idle),
      .stream_valid      (stream_valid),
      .stream_tokens     (stream_tokens),
      .gather_masked_nbrs(gather_masked_nbrs),
      .tickets           (tickets),
      .scale_masked_nbrs (scale_masked_nbrs),
      .masked_rows       (masked_rows),
      .no_context        (no_context),
      .row_nonfinite     (row_nonfinite),
      .query_nonfinite   (query_nonfinite),
      .result_nonfinite  (result_nonfinite),
      .query_error       (query_error),
      .query_error_detail(query_error_detail),
      .writes_done       (writes_done),
      .write_error       (write_error),
      .write_error_resp  (write_error_resp),
      .timeout_tag       (timeout_tag),
      .timeout_valid     (timeout_valid),
      .slot_busy         (slot_busy),
      .drop_slot         (drop_slot)
  );

  gxa_handshake_chk #(
      .Width($bits(job_result_t) + JobSlotW)
  ) u_result_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (job_result.valid),
      .ready  (job_result.ready),
      .payload({job_result.slot, job_result.result})
  );

  // TICKET MODEL
  ticket_t expected[$];
  int unsigned accepted;
  int unsigned errors;
  int unsigned cycle;
  int unsigned first_ticket_cycle;
  int unsigned last_ticket_cycle;
  bit flushed;
  int unsigned ticket_stall;

  function automatic void build_tickets(job_cfg_t c, logic [JobSlotW-1:0] slot);
    int unsigned groups;
    int unsigned tiles;
    int unsigned group_count;
    bit buffer;
    ticket_t t;
    groups = (c.mode == ModeAttention) ? (c.queries + QueryLanes - 1) / QueryLanes : 1;
    tiles = (c.tokens == 0) ? 1 : (c.tokens + TileTokens - 1) / TileTokens;
    group_count = (c.tokens == 0) ? 1 : groups;
    buffer = 1'b0;
    expected.delete();
    for (int unsigned h = 0; h < c.heads; h++) begin
      for (int unsigned tile = 0; tile < tiles; tile++) begin
        for (int unsigned g = 0; g < group_count; g++) begin
          t = '0;
          t.slot = slot;
          t.head = HeadW'(h);
          t.tile = TileW'(tile);
          t.group = GroupW'(g);
          if (c.tokens == 0) t.tokens = '0;
          else if (tile == tiles - 1) t.tokens = TokenCountW'(c.tokens - TileTokens * (tiles - 1));
          else t.tokens = TokenCountW'(TileTokens);
          t.first_tile = (tile == 0);
          t.last_tile  = (tile == tiles - 1);
          t.last_head  = (h == c.heads - 1);
          t.last_group = (g == group_count - 1);
          t.tile_buf   = buffer;
          expected.push_back(t);
        end
        if (c.tokens != 0) buffer = !buffer;
      end
      t = '0;
      t.slot = slot;
      t.head = HeadW'(h);
      t.last_head = (h == c.heads - 1);
      t.drain_only = 1'b1;
      expected.push_back(t);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    // a flushed pipeline takes nothing, so the queue must empty on its own
    tickets.ready <= !flushed && !flush && ($urandom_range(0, 99) >= ticket_stall);
    if (flush && drop_slot !== (JobSlots'(1) << job_slot)) begin
      $error("flush without the running slot dropped");
      errors <= errors + 1;
    end
    if (rst_n && tickets.valid && tickets.ready) begin
      if (flushed) begin
        $error("ticket accepted after flush");
        errors <= errors + 1;
      end else if (expected.size() == 0) begin
        $error("unexpected ticket %p", tickets.ticket);
        errors <= errors + 1;
      end else begin
        if (tickets.ticket !== expected[0]) begin
          $error("ticket %0d: seen %p, expected %p", accepted, tickets.ticket, expected[0]);
          errors <= errors + 1;
        end
        void'(expected.pop_front());
      end
      if (accepted == 0) first_ticket_cycle <= cycle;
      last_ticket_cycle <= cycle;
      accepted <= accepted + 1;
    end
  end

  // DECIDED PULSE
  // One pulse a started job, before its result, and for an ended job in the
  // cycle before flush.
  int unsigned decided_count;
  int unsigned decided_cycle;

  always @(posedge clk) begin
    if (rst_n && job_decided) begin
      decided_count <= decided_count + 1;
      decided_cycle <= cycle;
    end
    if (rst_n && job_decided && job_result.valid) begin
      $error("decided while a result is offered");
      errors <= errors + 1;
    end
    if (rst_n && flush && !(decided_count != 0 && decided_cycle + 1 == cycle)) begin
      $error("flush without a decided pulse in the cycle before");
      errors <= errors + 1;
    end
  end

  // JOB STEPS
  int unsigned next_seq;
  int unsigned jobs_run;
  int unsigned release_cycle;
  bit started;

  always @(posedge clk) begin
    if (job_start) started <= 1'b1;
    if (flush) flushed <= 1'b1;
  end

  task automatic fail(string what);
    $error("%s", what);
    errors++;
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic pulse_timeout(int unsigned port, rd_client_e client, logic [JobSlotW-1:0] slot);
    timeout_tag[port]   <= '{slot: slot, client: client, info: '0};
    timeout_valid[port] <= 1'b1;
    @(posedge clk);
    timeout_valid[port] <= 1'b0;
  endtask

  // Fires the job's ending event once the sink has taken end_at tickets.
  task automatic end_side(job_cfg_t c, logic [JobSlotW-1:0] slot);
    case (c.end_kind)
      EndAbortBeforeStream: begin
        wait (started);
        wait_cycles(1);
        abort_mask[slot] <= 1'b1;
      end
      EndAbortAtPost: begin
        // the mask rises in the cycle the result is offered, after the status
        // was decided, so the job keeps it
        wait (job_result.valid === 1'b1);
        abort_mask[slot] = 1'b1;
      end
      EndTimeoutAfterDecided: begin
        // timeout and abort mask in the cycle after a normal end was decided
        wait (job_decided === 1'b1);
        @(posedge clk);
        abort_mask[slot] <= 1'b1;
        pulse_timeout(0, ClientKey, slot);
      end
      EndAbortAtFinish: begin
        wait (accepted != 0 && expected.size() == 0);
        wait_cycles(4);
        abort_mask[slot] <= 1'b1;
      end
      EndAbortRunning, EndTimeout0, EndTimeout1, EndQueryError, EndAbortAndTimeout,
      EndTimeoutThenAbort: begin
        wait (accepted >= c.end_at);
        @(posedge clk);
        case (c.end_kind)
          EndAbortRunning: abort_mask[slot] <= 1'b1;
          EndTimeout0: pulse_timeout(0, ClientKey, slot);
          EndTimeout1: pulse_timeout(1, ClientValue, slot);
          EndQueryError: begin
            query_error_detail <= DetailReadPoison;
            query_error <= 1'b1;
            @(posedge clk);
            query_error <= 1'b0;
          end
          EndAbortAndTimeout: begin
            abort_mask[slot] <= 1'b1;
            pulse_timeout(1, ClientVscale, slot);
          end
          default: begin
            pulse_timeout(0, ClientKscale, slot);
            wait_cycles(2);
            abort_mask[slot] <= 1'b1;
          end
        endcase
      end
      default: ;
    endcase
  endtask

  // Plays the gather, the read ports and the write master for one job.
  task automatic units_side(job_cfg_t c, logic [JobSlotW-1:0] slot);
    wait (started);
    unit_idle[1] <= 1'b0;
    wait_cycles($urandom_range(1, 6));
    if (!flushed) begin
      stream_tokens <= StreamW'(c.tokens);
      stream_valid <= 1'b1;
      slot_busy[0][slot] <= 1'b1;
      slot_busy[1][slot] <= 1'b1;
      @(posedge clk);
      stream_valid <= 1'b0;
    end
    if (c.stray_timeouts) begin
      pulse_timeout(0, ClientDesc, slot);
      pulse_timeout(1, ClientValue, slot + 1'b1);
    end
    wait (flushed || (accepted != 0 && expected.size() == 0));
    if (!flushed) begin
      slot_busy[0][slot] <= 1'b0;
      slot_busy[1][slot] <= 1'b0;
      wait_cycles(3);
      gather_masked_nbrs <= 16'd3;
      scale_masked_nbrs <= 16'd4;
      masked_rows <= 32'd77;
      no_context <= c.flags[0] ? MaxHeads'(5) : '0;
      row_nonfinite <= c.flags[4] || c.flags[3];
      query_nonfinite <= c.flags[2];
      result_nonfinite <= c.flags[1];
      write_error <= c.flags[5];
      write_error_resp <= RespDecerr;
      @(posedge clk);
      row_nonfinite <= 1'b0;
      query_nonfinite <= 1'b0;
      result_nonfinite <= 1'b0;
      write_error <= 1'b0;
      wait_cycles(5);
    end
    if (flushed) begin
      // hold busy after flush to show the result waits for the drain
      wait_cycles(20);
      unit_idle[1] <= 1'b1;
      release_cycle = cycle + 1;
      if (slot_busy[0][slot] || slot_busy[1][slot]) begin
        release_cycle = cycle + 26;
        wait_cycles(15);
        slot_busy[0][slot] <= 1'b0;
        wait_cycles(10);
        slot_busy[1][slot] <= 1'b0;
      end
    end else begin
      unit_idle[1] <= 1'b1;
      writes_done  <= 1'b1;
      @(posedge clk);
      writes_done <= 1'b0;
      release_cycle = cycle + 1;
    end
  endtask

  function automatic status_e run_status(logic [5:0] flags);
    if (flags[5]) return StatusWriteError;
    if (flags[4] || flags[3] || flags[2]) return StatusNonfiniteInput;
    if (flags[1]) return StatusNonfiniteResult;
    if (flags[0]) return StatusNoContext;
    return StatusOk;
  endfunction

  task automatic run_job(job_cfg_t c);
    logic [JobSlotW-1:0] slot;
    desc_t desc;
    status_e want_status;
    logic [7:0] want_detail;
    bit queued_abort;
    bit ran;
    job_result_t seen;
    int unsigned offer_cycle;

    slot = JobSlotW'(next_seq);
    queued_abort = (c.end_kind inside {EndAbortQueued, EndAbortNoRoom});
    ran = !queued_abort;
    desc = '0;
    desc.query_count = 8'(c.queries);
    desc.head_count = 8'(c.heads);
    desc.mode = c.mode;
    desc.tag = 32'hc0de_0000 + next_seq;
    desc = with_pass_shape(desc);

    want_detail = '0;
    case (c.end_kind)
      EndNone, EndAbortAtPost, EndTimeoutAfterDecided: begin
        want_status = run_status(c.flags);
        if (c.flags[5]) want_detail = 8'(RespDecerr);
      end
      EndTimeout0: want_status = StatusTimeout;
      EndTimeout1: begin
        want_status = StatusTimeout;
        want_detail = 8'd1;
      end
      EndTimeoutThenAbort: want_status = StatusTimeout;
      EndQueryError: begin
        want_status = StatusQueryReadError;
        want_detail = DetailReadPoison;
      end
      default: want_status = StatusAborted;
    endcase

    @(posedge clk);
    release_cycle = '1;
    build_tickets(c, slot);
    if (queued_abort) expected.delete();
    accepted = 0;
    flushed = 1'b0;
    started = 1'b0;
    decided_count = 0;
    ticket_stall = c.stall;
    room[slot] <= !c.room_late && (c.end_kind != EndAbortNoRoom);
    if (c.end_kind == EndAbortQueued) abort_mask[slot] <= 1'b1;

    // offer the job
    job.valid <= 1'b1;
    job.desc <= desc;
    job.seq <= next_seq;
    job.slot <= slot;
    job.ring_index <= 16'(next_seq % 13);
    offer_cycle = cycle;

    fork
      begin
        if (ran) units_side(c, slot);
      end
      begin
        if (ran) end_side(c, slot);
      end
      begin
        if (c.room_late || c.end_kind == EndAbortNoRoom) begin
          wait_cycles(30);
          if (job.valid === 1'b1 && job.ready === 1'b1) fail("job taken without room");
          if (c.end_kind == EndAbortNoRoom) abort_mask[slot] <= 1'b1;
          else room[slot] <= 1'b1;
        end
      end
      begin
        do @(posedge clk); while (!(job.valid && job.ready));
        job.valid <= 1'b0;
        if ((c.room_late || c.end_kind == EndAbortNoRoom) && cycle < offer_cycle + 30) begin
          fail("job taken before room or abort");
        end
        do @(posedge clk); while (!(job_result.valid && job_result.ready));
        seen = job_result.result;
        if (ran && (decided_count != 1 || decided_cycle >= cycle)) begin
          fail($sformatf("job %0d: %0d decided pulses before the result", next_seq, decided_count));
        end
        if (!ran && decided_count != 0) fail("decided pulse for a job aborted in the queue");
        if (ran && !(c.end_kind inside {EndNone, EndAbortAtPost})
            && c.end_kind != EndTimeoutAfterDecided && drop_slot !== (JobSlots'(1) << slot)) begin
          fail("slot not dropped until the result");
        end
        if (job_result.slot != slot) fail("result slot wrong");
        if (ran && cycle < release_cycle) begin
          fail($sformatf("job %0d: result posted before the units were done", next_seq));
        end
      end
    join

    if (seen.status != want_status || seen.detail != want_detail) begin
      fail($sformatf(
           "job %0d: status %s detail %0d, expected %s detail %0d",
           next_seq,
           seen.status.name(),
           seen.detail,
           want_status.name(),
           want_detail
           ));
    end
    if (seen.seq != next_seq || seen.tag != desc.tag || seen.ring_index != 16'(next_seq % 13)) begin
      fail($sformatf("job %0d: identity wrong %p", next_seq, seen));
    end
    if (c.end_kind == EndNone) begin
      if (expected.size() != 0)
        fail($sformatf("job %0d: %0d tickets missing", next_seq, expected.size()));
      if (seen.masked_neighbors != 16'd7 || seen.masked_rows != 32'd77) fail("counts wrong");
      if (seen.no_context_mask != (c.flags[0] ? 16'd5 : 16'd0)) fail("no-context mask wrong");
    end
    if (!ran && (started || accepted != 0)) fail("job aborted in the queue was started");
    if (ran && !(c.end_kind inside {EndNone, EndAbortAtPost, EndTimeoutAfterDecided})
        && !flushed) begin
      fail("ended job without flush");
    end
    if (c.end_kind inside {EndAbortAtPost, EndTimeoutAfterDecided} && flushed) begin
      fail("finished job flushed");
    end
    if (c.measure_rate) begin
      if (last_ticket_cycle - first_ticket_cycle + 1 != accepted) begin
        fail($sformatf(
             "%0d tickets took %0d cycles", accepted, last_ticket_cycle - first_ticket_cycle + 1));
      end else begin
        $display("rate: %0d tickets in %0d cycles", accepted, accepted);
      end
    end
    abort_mask <= '0;
    wait_cycles(2);
    next_seq++;
    jobs_run++;
  endtask

  function automatic job_cfg_t shape(int unsigned queries, int unsigned heads, mode_e mode,
                                     int unsigned tokens);
    job_cfg_t c;
    c = '{
        queries: queries,
        heads: heads,
        mode: mode,
        tokens: tokens,
        end_kind: EndNone,
        end_at: 0,
        flags: '0,
        stall: 30,
        room_late: 1'b0,
        measure_rate: 1'b0,
        stray_timeouts: 1'b0
    };
    return c;
  endfunction

  // SCRIPT
  int unsigned token_list[6] = '{0, 1, 63, 64, 65, 8192};
  int unsigned query_list[3] = '{1, 9, 64};

  initial begin
    job_cfg_t c;
    rst_n = 1'b0;
    errors = 0;
    accepted = 0;
    jobs_run = 0;
    next_seq = 0;
    cycle = 0;
    decided_count = 0;
    decided_cycle = 0;
    ticket_stall = 0;
    flushed = 1'b0;
    started = 1'b0;
    release_cycle = 0;
    job.valid = 1'b0;
    job.desc = '0;
    job.seq = '0;
    job.slot = '0;
    job.ring_index = '0;
    job_result.ready = 1'b1;
    room = '1;
    abort_mask = '0;
    unit_idle = '1;
    stream_valid = 1'b0;
    stream_tokens = '0;
    gather_masked_nbrs = '0;
    scale_masked_nbrs = '0;
    masked_rows = '0;
    no_context = '0;
    row_nonfinite = 1'b0;
    query_nonfinite = 1'b0;
    result_nonfinite = 1'b0;
    query_error = 1'b0;
    query_error_detail = '0;
    writes_done = 1'b0;
    write_error = 1'b0;
    write_error_resp = '0;
    timeout_tag = '0;
    timeout_valid = '0;
    slot_busy = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // shapes
    foreach (token_list[t]) begin
      foreach (query_list[q]) begin
        run_job(shape(query_list[q], 1, ModeAttention, token_list[t]));
        run_job(shape(query_list[q], 16, ModeAttention, token_list[t]));
      end
      run_job(shape(64, 1, ModePoolSum, token_list[t]));
      run_job(shape(64, 16, ModePoolMax, token_list[t]));
    end
    run_job(shape(8, 3, ModeAttention, 130));
    run_job(shape(17, 2, ModePoolMean, 129));
    $display("shapes done after %0d jobs", jobs_run);

    // one ticket a cycle with the sink always ready
    c = shape(64, 16, ModeAttention, 8192);
    c.stall = 0;
    c.measure_rate = 1'b1;
    run_job(c);

    // result priority over every flag combination
    for (int unsigned f = 0; f < 64; f++) begin
      c = shape(1, 1, ModeAttention, 1);
      c.flags = 6'(f);
      run_job(c);
    end

    // ending events
    c = shape(64, 4, ModeAttention, 300);
    c.end_kind = EndAbortRunning;
    c.end_at = 100;
    run_job(c);
    c.end_kind = EndTimeout0;
    c.end_at   = 7;
    run_job(c);
    c.end_kind = EndTimeout1;
    c.end_at   = 150;
    run_job(c);
    c.end_kind = EndQueryError;
    c.end_at   = 1;
    run_job(c);
    c.end_kind = EndAbortAndTimeout;
    c.end_at   = 40;
    run_job(c);
    c.end_kind = EndTimeoutThenAbort;
    c.end_at   = 40;
    run_job(c);
    c.end_kind = EndAbortBeforeStream;
    run_job(c);
    c.end_kind = EndAbortAtFinish;
    run_job(c);
    c.end_kind = EndAbortAtPost;
    run_job(c);
    c.end_kind = EndTimeoutAfterDecided;
    c.flags = 6'b000010;
    run_job(c);
    c.flags = '0;
    c.end_kind = EndAbortQueued;
    run_job(c);
    c.end_kind = EndAbortNoRoom;
    run_job(c);

    // room gating, stray timeouts, and a normal job after every kind of end
    c = shape(64, 2, ModeAttention, 65);
    c.room_late = 1'b1;
    run_job(c);
    c = shape(9, 2, ModeAttention, 200);
    c.stray_timeouts = 1'b1;
    run_job(c);
    run_job(shape(64, 1, ModeAttention, 64));

    if (errors == 0) $display("TEST PASSED (%0d jobs)", jobs_run);
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED watchdog");
      $finish;
    end
  end

endmodule
