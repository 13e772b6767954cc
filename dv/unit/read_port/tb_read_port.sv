// Random and directed traffic through one read port against an AXI responder and an in-order scoreboard.
module tb_read_port;
  import gxa_pkg::*;

  localparam int unsigned Watchdog = 400_000;  // cycles of one phase
  localparam int unsigned MaxSeq = 1 << 16;
  localparam int unsigned RateBursts = 4000;  // bursts of each full-rate run
  localparam int unsigned RateMargin = 2000;  // beats at each end left out of the middle

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  gxa_rd_req_if request ();
  gxa_rd_beat_if beats ();

  logic [JobSlots-1:0] drop_slot;
  logic [JobSlots-1:0] slot_busy;
  logic [31:0] timeout_cycles;
  logic timeout_valid;
  rd_tag_t timeout_tag;
  logic stray_beat;
  logic idle;

  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AxiIdW-1:0] rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic [AxiRuserW-1:0] ruser;

  gxa_read_port u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (request.port),
      .beat_out      (beats.port),
      .drop_slot     (drop_slot),
      .slot_busy     (slot_busy),
      .timeout_cycles(timeout_cycles),
      .timeout_valid (timeout_valid),
      .timeout_tag   (timeout_tag),
      .stray_beat    (stray_beat),
      .idle          (idle),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_arcache (arcache),
      .m_axi_arprot  (arprot),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (rready),
      .m_axi_rid     (rid),
      .m_axi_rdata   (rdata),
      .m_axi_rresp   (rresp),
      .m_axi_rlast   (rlast),
      .m_axi_ruser   (ruser)
  );

  // ---------------------------------------------------------------------------
  // KNOBS OF THE CURRENT PHASE
  // ---------------------------------------------------------------------------
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned arready_pct;  // chance of ARREADY in a cycle
  int unsigned rvalid_pct;  // chance of offering a beat when one is due
  int unsigned consumer_pct;  // chance of beat ready
  int unsigned error_pct;  // chance of SLVERR, DECERR or poison on a beat
  int unsigned never_pct;  // chance that a burst is left unanswered
  int unsigned late_at;  // cycle from which unanswered bursts are answered, 0 never
  int unsigned stray_pct;
  int unsigned request_pct;
  int unsigned request_limit;
  int unsigned fixed_len;  // 0: random 1 to 4 beats, else beats
  bit oldest_first;  // answer due bursts in AR order instead of at random
  logic [JobSlots-1:0] slot_mask;  // job slots the requester draws from
  logic force_error;  // next burst: SLVERR, DECERR and poison, one per beat

  // ---------------------------------------------------------------------------
  // BOOKKEEPING
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned seq;
    logic [AxiIdW-1:0] id;
    int unsigned len;
    int unsigned sent;
    longint unsigned due;
    bit never;
  } burst_t;

  typedef struct {
    int unsigned seq;
    logic [JobSlotW-1:0] slot;
    int unsigned len;
    int unsigned delivered;
    bit dropped;
    bit timed_out;
  } expect_t;

  longint unsigned cycle;
  int unsigned errors;
  bit releasing;
  int unsigned max_open;
  burst_t open_bursts[$];
  expect_t expected[$];
  logic [1:0] beat_resp[MaxSeq][4];
  logic beat_poison[MaxSeq][4];
  longint unsigned done_at[MaxSeq];
  longint unsigned taken_at[MaxSeq];
  longint unsigned offered_at;  // first cycle the current request was offered
  bit offer_pending;
  longint unsigned last_head_timeout_at;
  bit exact_timing;  // every burst of the phase is alone in the port
  bit time_moved;  // the port's cycle counter was moved in this phase
  bit answered[MaxSeq];
  int unsigned next_seq;
  int unsigned requested;
  int unsigned delivered_bursts;
  int unsigned delivered_beats;
  int unsigned timeouts_seen;
  int unsigned wait_timeouts;
  int unsigned strays_sent;
  int unsigned strays_seen;
  int unsigned refused;
  longint unsigned first_beat_at;
  longint unsigned last_beat_at;
  int unsigned beats_in_window;

  // Cycles of the rate window by what held the port back, counted apart for
  // the first and the last margin_beats delivered beats and the middle.
  typedef struct {
    int unsigned out_idle[3];  // no beat delivered
    int unsigned head_open;  // no beat delivered, head burst not fully landed
    int unsigned r_idle[3];  // no R beat taken
    int unsigned slots_full;  // every reorder slot in use
    int unsigned ids_busy;  // no free ID
    longint unsigned slots_used;  // sum of slots in use
  } rate_count_t;

  bit measuring;
  int unsigned margin_beats;
  int unsigned window_beats;  // beats the phase delivers
  rate_count_t rate_running;
  rate_count_t rate_window;  // rate_running at the last delivered beat
  longint unsigned middle_from;  // cycle of the last beat before the middle
  longint unsigned middle_to;  // cycle of the last beat of the middle
  longint unsigned first_r_at;
  longint unsigned last_r_at;

  function automatic logic [AxiDataW-1:0] beat_data(int unsigned seq, int unsigned beat);
    logic [31:0] word;
    word = 32'hc0de_0000 ^ (seq << 2) ^ beat;
    return {16{word}};
  endfunction

  function automatic int unsigned beats_sent(int unsigned seq);
    foreach (open_bursts[i]) if (open_bursts[i].seq == seq) return open_bursts[i].sent;
    return 4;
  endfunction

  function automatic bit id_open(logic [AxiIdW-1:0] id);
    foreach (open_bursts[i]) if (open_bursts[i].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic longint unsigned max_cycle(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  task automatic fail(string text);
    $error("%0d: %s", cycle, text);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // REQUESTER
  // ---------------------------------------------------------------------------
  // The handshake is taken from the clock edge, because ready seen at the
  // falling edge already belongs to the next cycle.
  bit request_taken;

  always @(posedge clk) request_taken = rst_n && request.valid && request.ready;

  always @(negedge clk) begin
    if (!rst_n && !releasing) begin
      request.valid <= 1'b0;
    end else if (!request.valid || request_taken) begin
      if (requested < request_limit && $urandom_range(99) < request_pct) begin
        rd_req_t next;
        int unsigned len;
        logic [JobSlotW-1:0] slot;
        len = (fixed_len != 0) ? fixed_len : $urandom_range(1, 4);
        do slot = JobSlotW'($urandom_range(JobSlots - 1)); while (!slot_mask[slot]);
        next.addr = '0;
        next.addr[47:24] = 24'($urandom);
        next.addr[23:8] = next_seq[15:0];
        next.len = 2'(len - 1);
        next.tag.slot = slot;
        next.tag.client = ClientKey;
        next.tag.info = RdInfoW'(next_seq);
        request.req   <= next;
        request.valid <= 1'b1;
        next_seq = (next_seq + 1) % MaxSeq;
        requested++;
      end else begin
        request.valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI RESPONDER
  // ---------------------------------------------------------------------------
  int chosen;

  always @(negedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      chosen = -1;
    end else begin
      arready <= ($urandom_range(99) < arready_pct);

      // next beat, any open burst whose time has come
      rvalid  <= 1'b0;
      chosen = -1;
      if ($urandom_range(99) < rvalid_pct) begin
        int candidates[$];
        candidates.delete();
        foreach (open_bursts[i]) begin
          if (open_bursts[i].due <= cycle &&
              (!open_bursts[i].never || (late_at != 0 && cycle >= late_at)))
            candidates.push_back(i);
        end
        if (candidates.size() != 0) begin
          burst_t burst;
          logic [1:0] resp;
          logic poison;
          chosen = oldest_first ? candidates[0] : candidates[$urandom_range(candidates.size()-1)];
          burst  = open_bursts[chosen];
          resp   = RespOkay;
          poison = 1'b0;
          if ($urandom_range(999) < error_pct * 10) begin
            case ($urandom_range(
                2
            ))
              0: resp = RespSlverr;
              1: resp = RespDecerr;
              default: poison = 1'b1;
            endcase
          end
          if (burst.sent == 1) resp = (resp == RespOkay) ? RespExokay : resp;
          rvalid <= 1'b1;
          rid <= burst.id;
          rdata <= beat_data(burst.seq, burst.sent);
          rresp <= resp;
          ruser <= poison;
          rlast <= (burst.sent == burst.len - 1);
          beat_resp[burst.seq][burst.sent]   = resp;
          beat_poison[burst.seq][burst.sent] = poison;
        end else if (!arvalid && $urandom_range(999) < stray_pct * 10) begin
          logic [AxiIdW-1:0] id;
          id = AxiIdW'($urandom);
          if (!id_open(id)) begin
            rvalid <= 1'b1;
            rid <= id;
            rdata <= '1;
            rresp <= RespOkay;
            ruser <= 1'b0;
            rlast <= 1'b1;
            strays_sent++;
          end
        end
      end
    end
  end

  // AR taken, beat sent
  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && arready) begin
        burst_t burst;
        burst.seq = araddr[23:8];
        burst.id = arid;
        burst.len = arlen + 1;
        burst.sent = 0;
        burst.due = cycle + $urandom_range(latency_max, latency_min);
        burst.never = ($urandom_range(99) < never_pct);
        answered[burst.seq] = 1'b0;
        if (force_error) begin
          burst.never = 1'b0;
        end
        open_bursts.push_back(burst);
        if (open_bursts.size() > max_open) max_open = open_bursts.size();
      end
      if (rvalid && rready && chosen >= 0) begin
        open_bursts[chosen].sent++;
        if (open_bursts[chosen].sent == open_bursts[chosen].len) begin
          answered[open_bursts[chosen].seq] = 1'b1;
          done_at[open_bursts[chosen].seq]  = cycle;
          open_bursts.delete(chosen);
        end
        chosen = -1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONSUMER AND SCOREBOARD
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    beats.ready <= rst_n && ($urandom_range(99) < consumer_pct);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // rate counters, ahead of this cycle's beat
      if (measuring) begin
        if (rvalid && rready) begin
          if (first_r_at == 0) first_r_at = cycle;
          last_r_at = cycle;
        end
        if (first_beat_at != 0 || (beats.valid && beats.ready)) begin
          int unsigned part;
          part = (beats_in_window < margin_beats) ? 0 :
              (beats_in_window < window_beats - margin_beats) ? 1 : 2;
          if (!(beats.valid && beats.ready)) begin
            rate_running.out_idle[part]++;
            if (u_dut.used != 0 && !u_dut.slot_complete[u_dut.head]) rate_running.head_open++;
          end
          if (!(rvalid && rready)) rate_running.r_idle[part]++;
          if (u_dut.used == PortSlots) rate_running.slots_full++;
          if (!u_dut.id_found) rate_running.ids_busy++;
          rate_running.slots_used += u_dut.used;
        end
      end

      if (request.valid && !offer_pending) offered_at = cycle;
      offer_pending = request.valid && !request.ready;

      // requests taken or refused
      if (request.valid && request.ready) begin
        taken_at[request.req.tag.info] = cycle;
        if (drop_slot[request.req.tag.slot]) begin
          refused++;
        end else begin
          expect_t entry;
          entry.seq = request.req.tag.info;
          entry.slot = request.req.tag.slot;
          entry.len = request.req.len + 1;
          entry.delivered = 0;
          entry.dropped = 1'b0;
          entry.timed_out = 1'b0;
          expected.push_back(entry);
        end
      end

      foreach (expected[i]) if (drop_slot[expected[i].slot]) expected[i].dropped = 1'b1;

      // timeouts name an unanswered burst or a request waiting for an ID
      if (timeout_valid) begin
        int unsigned seq;
        bit found;
        seq   = timeout_tag.info;
        found = 1'b0;
        timeouts_seen++;
        foreach (expected[i]) begin
          if (expected[i].seq == seq) begin
            found = 1'b1;
            expected[i].timed_out = 1'b1;
            if (expected[i].delivered != 0) fail($sformatf("timeout of delivered burst %0d", seq));
          end
        end
        // A burst taken in cycle c0 fires in c0 + T + 2 at the earliest, later
        // only behind an older head or while its own beats are landing.
        if (!found) begin
          if (request.valid && request.req.tag.info == seq) begin
            wait_timeouts++;
            if (cycle != max_cycle(offered_at + timeout_cycles + 2, last_head_timeout_at + 4))
              fail($sformatf(
                   "waiting request %0d offered at %0d timed out at %0d", seq, offered_at, cycle));
          end else begin
            fail($sformatf("timeout names unknown burst %0d", seq));
          end
        end else begin
          last_head_timeout_at = cycle;
          if (answered[seq] && done_at[seq] + 2 < cycle)
            fail($sformatf("timeout of burst %0d answered at %0d", seq, done_at[seq]));
          if (!time_moved && cycle < taken_at[seq] + max_cycle(timeout_cycles, 2) + 2)
            fail($sformatf("burst %0d taken at %0d timed out early", seq, taken_at[seq]));
          if (exact_timing && beats_sent(
                  seq
              ) == 0 && cycle != taken_at[seq] + max_cycle(
                  timeout_cycles, 2
              ) + 2)
            fail($sformatf("burst %0d taken at %0d timed out at %0d", seq, taken_at[seq], cycle));
        end
      end

      if (stray_beat) strays_seen++;

      // delivered beats in issue order
      if (beats.valid && beats.ready) begin
        rd_beat_t beat;
        int unsigned seq;
        beat = beats.beat;
        seq  = beat.tag.info;
        while (expected.size() != 0 && expected[0].seq != seq &&
               (expected[0].dropped || expected[0].timed_out))
        void'(expected.pop_front());
        if (expected.size() == 0 || expected[0].seq != seq) begin
          fail($sformatf("beat of burst %0d out of order", seq));
        end else begin
          if (expected[0].timed_out || expected[0].dropped)
            fail($sformatf("beat of dropped or timed-out burst %0d delivered", seq));
          if (beat.beat != 2'(expected[0].delivered)) fail($sformatf("burst %0d beat index", seq));
          if (beat.tag.slot != expected[0].slot) fail($sformatf("burst %0d tag", seq));
          if (beat.data !== beat_data(seq, expected[0].delivered))
            fail($sformatf("burst %0d beat %0d data", seq, expected[0].delivered));
          if (beat.resp !== beat_resp[seq][expected[0].delivered] ||
              beat.poison !== beat_poison[seq][expected[0].delivered])
            fail($sformatf("burst %0d beat %0d resp or poison", seq, expected[0].delivered));
          if (beat.last != (expected[0].delivered == expected[0].len - 1))
            fail($sformatf("burst %0d last flag", seq));
          expected[0].delivered++;
          delivered_beats++;
          if (first_beat_at == 0) first_beat_at = cycle;
          last_beat_at = cycle;
          beats_in_window++;
          rate_window = rate_running;
          if (beats_in_window == margin_beats) middle_from = cycle;
          if (beats_in_window == window_beats - margin_beats) middle_to = cycle;
          if (expected[0].delivered == expected[0].len) begin
            void'(expected.pop_front());
            delivered_bursts++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PHASE HELPERS
  // ---------------------------------------------------------------------------
  task automatic defaults();
    latency_min = 20;
    latency_max = 300;
    arready_pct = 90;
    rvalid_pct = 85;
    consumer_pct = 80;
    error_pct = 2;
    never_pct = 0;
    late_at = 0;
    stray_pct = 0;
    request_pct = 70;
    request_limit = 0;
    fixed_len = 0;
    oldest_first = 1'b0;
    slot_mask = '1;
    force_error = 1'b0;
    drop_slot = '0;
    timeout_cycles = '0;
    exact_timing = 1'b0;
    time_moved = 1'b0;
  endtask

  // The requester is let go in the last reset cycle, so its request is
  // offered in the first cycle after reset.
  task automatic reset_all(int unsigned cycles);
    rst_n = 1'b0;
    open_bursts.delete();
    expected.delete();
    repeat (cycles - 1) @(negedge clk);
    releasing = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    releasing = 1'b0;
  endtask

  // wait until the port and the responder are empty and every expected burst is settled
  task automatic settle(string phase);
    longint unsigned start;
    start = cycle;
    while (!(requested >= request_limit && !request.valid && idle && open_bursts.size() == 0 &&
             !rvalid)) begin
      @(negedge clk);
      if (cycle - start > Watchdog) begin
        fail($sformatf(
             "%s: watchdog, %0d open bursts, %0d expected",
             phase,
             open_bursts.size(),
             expected.size()
             ));
        return;
      end
    end
    repeat (4) @(negedge clk);
    while (expected.size() != 0 && (expected[0].dropped || expected[0].timed_out))
      void'(expected.pop_front());
    if (expected.size() != 0)
      fail($sformatf("%s: %0d bursts never delivered", phase, expected.size()));
    if (slot_busy != '0) fail($sformatf("%s: slot_busy %b when idle", phase, slot_busy));
    $display("%s: done at cycle %0d, %0d bursts delivered, %0d timeouts, %0d strays", phase, cycle,
             delivered_bursts, timeouts_seen, strays_seen);
  endtask

  // 4-beat bursts at 200 cycles with 10% ARREADY stalls, rate from the first
  // to the last delivered beat, and over the middle of the run when it
  // delivers more than twice margin beats
  task automatic rate_phase(string phase, bit in_order, int unsigned consumer,
                            int unsigned bursts, int unsigned margin, output real rate);
    longint unsigned cycles;
    defaults();
    latency_min = 200;
    latency_max = 200;
    arready_pct = 90;
    rvalid_pct = 100;
    consumer_pct = consumer;
    fixed_len = 4;
    request_pct = 100;
    oldest_first = in_order;
    requested = 0;
    request_limit = bursts;
    first_beat_at = 0;
    beats_in_window = 0;
    window_beats = 4 * bursts;
    margin_beats = margin;
    first_r_at = 0;
    last_r_at = 0;
    rate_running = '{default: 0};
    rate_window = '{default: 0};
    measuring = 1'b1;
    settle(phase);
    measuring = 1'b0;

    cycles = last_beat_at - first_beat_at + 1;
    rate = real'(beats_in_window) / real'(cycles);
    $display("%s: %0d beats in %0d cycles, %0.3f beats a cycle", phase, beats_in_window, cycles,
             rate);
    if (beats_in_window != window_beats)
      fail($sformatf("%s: %0d beats delivered of %0d", phase, beats_in_window, window_beats));
    if (margin != 0) begin
      $display("%s: beats %0d to %0d in %0d cycles, %0.4f beats a cycle", phase, margin + 1,
               window_beats - margin, middle_to - middle_from,
               real'(window_beats - 2 * margin) / real'(middle_to - middle_from));
      $display("%s: cycles without a delivered beat %0d, %0d, %0d (first %0d beats, middle, last)",
               phase, rate_window.out_idle[0], rate_window.out_idle[1], rate_window.out_idle[2],
               margin);
      $display("%s: cycles without an R beat %0d, %0d, %0d (first %0d beats, middle, last)",
               phase, rate_window.r_idle[0], rate_window.r_idle[1], rate_window.r_idle[2], margin);
    end else begin
      $display("%s: %0d cycles without a delivered beat, %0d without an R beat", phase,
               rate_window.out_idle.sum(), rate_window.r_idle.sum());
    end
    $display("%s: %0d of the cycles without a delivered beat with the head burst open", phase,
             rate_window.head_open);
    $display("%s: first beat %0d cycles after the first R beat, last beat %0d after the last",
             phase, first_beat_at - first_r_at, last_beat_at - last_r_at);
    $display("%s: %0d cycles with every slot in use, %0d with no free ID, %0.1f slots in use",
             phase, rate_window.slots_full, rate_window.ids_busy,
             real'(rate_window.slots_used) / real'(cycles));
  endtask

  // wait for a condition under the cycle watchdog
  `define WAIT_UNTIL(cond, what) \
    begin \
      longint unsigned start; \
      start = cycle; \
      while (!(cond)) begin \
        @(negedge clk); \
        if (cycle - start > Watchdog) begin \
          fail({"watchdog: ", what}); \
          break; \
        end \
      end \
    end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Moves the port's cycle counter, standing in for a long stretch of time.
  // Multiples of 2^31 are still passed one cycle at a time.
  logic [31:0] forced_now;

  task automatic set_now(logic [31:0] value);
    forced_now = value;
    time_moved = 1'b1;
    force u_dut.now = forced_now;
    @(negedge clk);
    release u_dut.now;
  endtask

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  real rate;

  initial begin
    errors = 0;
    measuring = 1'b0;
    releasing = 1'b0;
    offer_pending = 1'b0;
    last_head_timeout_at = 0;
    max_open = 0;
    cycle = 0;
    next_seq = 0;
    requested = 0;
    request.valid = 1'b0;
    beats.ready = 1'b0;
    defaults();
    reset_all(4);

    // random traffic, errors on any beat, strays, all IDs in use
    request_limit = 400;
    request_pct = 100;
    stray_pct = 2;
    error_pct = 3;
    settle("random");
    if (strays_seen != strays_sent)
      fail($sformatf("strays sent %0d seen %0d", strays_sent, strays_seen));

    // full load with the consumer's ready low 10% of the time
    rate_phase("full load, answered in AR order", 1'b1, 90, 400, 0, rate);
    rate_phase("full load, answered in random order", 1'b0, 90, 400, 0, rate);

    // full rate with the consumer always ready, where one beat a cycle is 25.6 GB/s
    rate_phase("full rate, answered in AR order", 1'b1, 100, RateBursts, RateMargin, rate);
    if (rate < 0.99) fail($sformatf("full rate in AR order %0.3f beats a cycle, below 0.99", rate));
    rate_phase("full rate, answered in random order", 1'b0, 100, RateBursts, RateMargin, rate);

    // error on the last beat and on every beat
    defaults();
    error_pct = 100;
    requested = 0;
    request_limit = 200;
    settle("errors");

    // timeout, quarantine and late answers
    defaults();
    timeout_cycles = 400;
    latency_min = 10;
    latency_max = 100;
    never_pct = 10;
    late_at = cycle + 2000;
    requested = 0;
    request_limit = 300;
    timeouts_seen = 0;
    settle("timeout");
    if (timeouts_seen == 0) fail("timeout phase saw no timeout");

    // the beat that lands in the cycle of the timeout (protocol model case)
    for (int unsigned offset = 0; offset < 8; offset++) begin
      defaults();
      timeout_cycles = 100;
      latency_min = 96 + offset;
      latency_max = 96 + offset;
      rvalid_pct = 100;
      arready_pct = 100;
      consumer_pct = 100;
      fixed_len = 1 + offset % 4;
      exact_timing = 1'b1;
      requested = 0;
      request_limit = 1;
      settle($sformatf("land at timeout %0d", offset));
    end

    // a burst taken just before the cycle counter wraps
    defaults();
    timeout_cycles = 100;
    never_pct = 100;
    exact_timing = 1'b1;
    set_now(32'hffff_ffc0);
    requested = 0;
    request_limit = 1;
    timeouts_seen = 0;
    `WAIT_UNTIL(timeouts_seen != 0, "timeout across the counter wrap")
    late_at = cycle + 10;
    settle("timeout across the wrap");

    // Timer off while a burst stays open for more than 2^32 cycles, then on
    // with a TIMEOUT above the wrapped age: it must fire at once.
    defaults();
    never_pct = 100;
    timeouts_seen = 0;
    set_now(32'h0000_0100);
    requested = 0;
    request_limit = 1;
    `WAIT_UNTIL(requested == 1 && !request.valid && u_dut.used != 0, "burst taken")
    wait_cycles(5);
    set_now(32'h7fff_fff0);
    wait_cycles(40);
    set_now(32'hffff_fff0);
    wait_cycles(40);
    set_now(u_dut.slot_stamp[u_dut.head] + 32'h0000_1000);
    wait_cycles(100);
    if (timeouts_seen != 0) fail("timeout with the timer off");
    timeout_cycles = 100_000;
    wait_cycles(3);
    if (timeouts_seen != 1) fail("timer turned on after 2^32 cycles did not fire at once");
    late_at = cycle + 10;
    settle("timer on after a long stretch");

    // drop of job slot 0 while slot 2 holds a live descriptor burst (DR-02)
    defaults();
    latency_min = 500;
    latency_max = 800;
    slot_mask = 4'b0001;
    requested = 0;
    request_limit = 40;
    `WAIT_UNTIL(requested == 40, "40 requests")
    slot_mask = 4'b0100;
    request_limit = 41;
    wait_cycles(20);
    drop_slot = 4'b0001;
    `WAIT_UNTIL(slot_busy[0] == 1'b0, "slot 0 drained")
    drop_slot = '0;
    settle("drop with live descriptor");

    // abort with all bursts outstanding
    defaults();
    latency_min = 1000;
    latency_max = 1500;
    fixed_len = 4;
    slot_mask = 4'b0010;
    requested = 0;
    request_limit = 80;
    `WAIT_UNTIL(u_dut.used == PortSlots, "every slot in use")
    drop_slot = 4'b0010;
    `WAIT_UNTIL(slot_busy[1] == 1'b0, "slot 1 drained")
    drop_slot = '0;
    request_limit = requested;
    settle("abort with all outstanding");
    if (max_open < PortIds) fail($sformatf("at most %0d bursts were outstanding", max_open));

    // every ID held, the waiting request times out and is then dropped
    defaults();
    timeout_cycles = 300;
    never_pct = 100;
    late_at = cycle + 2500;
    slot_mask = 4'b1000;
    requested = 0;
    request_limit = PortIds + 1;
    wait_timeouts = 0;
    last_head_timeout_at = 0;
    `WAIT_UNTIL(wait_timeouts != 0, "timeout of a request waiting for an ID")
    drop_slot = 4'b1000;
    `WAIT_UNTIL(slot_busy[3] == 1'b0, "slot 3 drained")
    drop_slot = '0;
    settle("all IDs held");

    // AR channel stalled: the bursts in the AR buffer time out, then the next
    // request waits with an empty ring and free IDs, and must time out too
    defaults();
    timeout_cycles = 200;
    arready_pct = 0;
    slot_mask = 4'b0100;
    requested = 0;
    request_limit = 3;
    wait_timeouts = 0;
    last_head_timeout_at = 0;
    `WAIT_UNTIL(wait_timeouts != 0, "timeout of a request behind a stalled AR channel")
    drop_slot = 4'b0100;
    `WAIT_UNTIL(slot_busy[2] == 1'b0 && !request.valid, "slot 2 drained")
    drop_slot   = '0;
    arready_pct = 90;
    settle("AR channel stalled");

    // reset in mid-traffic, request in the first cycle after reset
    defaults();
    latency_min = 50;
    latency_max = 400;
    requested = 0;
    request_limit = 150;
    wait_cycles(300);
    request_pct = 100;
    reset_all(3);
    requested = 0;
    request_limit = 50;
    @(posedge clk);
    if (!request.valid) fail("no request in the first cycle after reset");
    if (arvalid || beats.valid || rready) fail("port active in the first cycle after reset");
    settle("reset in traffic");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
