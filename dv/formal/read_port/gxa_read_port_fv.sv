// Formal harness of the read port with drops, timeouts, late and stray responses.
module gxa_read_port_fv
  import gxa_pkg::*;
#(
    parameter int unsigned Ids = 4,
    parameter int unsigned Slots = 4,
    parameter bit Fair = 1'b0,  // 1 bounds every wait of the memory, AR and client
    parameter bit CheckDrain = 1'b0,  // drain bound, with Fair
    parameter bit Lemmas = 1'b0,  // invariants that make the checks inductive
    parameter int unsigned Patience = 4,  // longest wait of a fair peer, cycles
    parameter int unsigned DrainBound = 32,  // cycles from a drop to slot_busy low
    localparam int unsigned IdW = (Ids > 1) ? $clog2(Ids) : 1,
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned MarkW = 5  // stray flag, color, beat
) (
    input logic clk,

    // free inputs of the solver
    input logic                req_valid_in,
    input logic [         1:0] req_len_in,
    input logic [JobSlotW-1:0] req_slot_in,
    input logic                pick_in,
    input logic [JobSlots-1:0] drop_in,
    input logic                beat_ready_in,
    input logic                arready_in,
    input logic                rvalid_in,
    input logic [  AxiIdW-1:0] rid_in,
    input logic                rlast_in,
    input logic [   MarkW-2:0] stray_data_in,
    input logic [         1:0] rresp_in,
    input logic                ruser_in
);

  localparam int unsigned StallBound = 4;  // cycles a ready head may wait for its first beat
  localparam logic [1:0] ColorX = 2'b01;
  localparam logic [1:0] ColorY = 2'b10;

  logic rst_n;
  logic started;

  // one reset cycle, then free of resets
  initial rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;
  assign started = rst_n;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  gxa_rd_req_if request ();
  gxa_rd_beat_if beats ();

  logic [JobSlots-1:0] drop_slot;
  logic [JobSlots-1:0] slot_busy;
  logic timeout_valid;
  rd_tag_t timeout_tag;
  logic stray_beat;
  logic idle;
  logic arvalid;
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
  logic rlast;

  gxa_read_port #(
      .Ids  (Ids),
      .Slots(Slots)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (request.port),
      .beat_out      (beats.port),
      .drop_slot     (drop_slot),
      .slot_busy     (slot_busy),
      .timeout_cycles(32'd1),
      .timeout_valid (timeout_valid),
      .timeout_tag   (timeout_tag),
      .stray_beat    (stray_beat),
      .idle          (idle),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready_in),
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
      .m_axi_rresp   (rresp_in),
      .m_axi_rlast   (rlast),
      .m_axi_ruser   (ruser_in)
  );

  // ---------------------------------------------------------------------------
  // DROPS
  // ---------------------------------------------------------------------------
  // The owner holds a drop until slot_busy has fallen, and may raise it at any time.
  logic [JobSlots-1:0] drop_hold;

  assign drop_slot = drop_in | drop_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) drop_hold <= '0;
    else drop_hold <= drop_slot & slot_busy;
  end

  // ---------------------------------------------------------------------------
  // CLIENT
  // ---------------------------------------------------------------------------
  // Two bursts are watched, X and a later Y, chosen by the solver when first
  // offered. Their color rides in the tag and the address, so the memory
  // returns it in the data. A request holds until taken.
  logic req_hold;
  logic [1:0] hold_len;
  logic [JobSlotW-1:0] hold_slot;
  logic [1:0] hold_color;
  logic [1:0] offer_color;
  logic [1:0] req_color;
  logic taken;
  logic issued;
  logic x_chosen;
  logic x_taken;
  logic y_chosen;

  always_comb begin
    offer_color = '0;
    if (pick_in && !x_chosen) offer_color = ColorX;
    else if (pick_in && x_taken && !y_chosen) offer_color = ColorY;
  end

  assign req_color = req_hold ? hold_color : offer_color;
  assign taken = request.valid && request.ready;
  assign issued = taken && !drop_slot[request.req.tag.slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_hold <= 1'b0;
    end else begin
      req_hold   <= request.valid && !request.ready;
      hold_len   <= request.req.len;
      hold_slot  <= request.req.tag.slot;
      hold_color <= req_color;
    end
  end

  assign request.valid = rst_n && (req_valid_in || req_hold);
  assign request.req.len = req_hold ? hold_len : req_len_in;
  assign request.req.tag.slot = req_hold ? hold_slot : req_slot_in;
  assign request.req.tag.client = ClientKey;
  assign request.req.tag.info = RdInfoW'(req_color);
  assign request.req.addr = AxiAddrW'({req_color, 8'h00});
  assign beats.ready = beat_ready_in;

  // ---------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------
  // Beats of one ID come in order and any owed ID may go next, including one
  // held by the port after a timeout. A stray beat may come on an ID outside
  // the pool or one that neither the memory nor the port has outstanding, and
  // carries the stray flag in its data.
  logic [Ids-1:0] owed;
  logic [1:0] id_color[Ids];
  logic [1:0] id_len[Ids];
  logic [1:0] id_beat[Ids];
  logic [IdW-1:0] rid_index;
  logic rid_in_pool;
  logic rid_owed;
  logic rid_idle;
  logic stray;
  logic r_take;

  assign rid_index = rid_in[IdW-1:0];
  assign rid_in_pool = (32'(rid_in) < Ids);
  assign rid_owed = rid_in_pool && owed[rid_index];
  assign rid_idle = !rid_in_pool ||
      (!owed[rid_index] && !u_dut.id_busy[rid_index] && !u_dut.id_held[rid_index]);
  assign rvalid = rst_n && rvalid_in && (rid_owed || rid_idle);
  assign rid = rid_in;
  assign stray = !rid_owed;
  assign rdata = stray ? AxiDataW'({1'b1, stray_data_in}) :
      AxiDataW'({1'b0, id_color[rid_index], id_beat[rid_index]});
  assign rlast = stray ? rlast_in : (id_beat[rid_index] == id_len[rid_index]);
  assign r_take = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      if (r_take && !stray) begin
        id_beat[rid_index] <= id_beat[rid_index] + 1'b1;
        if (rlast) owed[rid_index] <= 1'b0;
      end
      if (arvalid && arready_in) begin
        owed[arid[IdW-1:0]] <= 1'b1;
        id_color[arid[IdW-1:0]] <= araddr[9:8];
        id_len[arid[IdW-1:0]] <= arlen[1:0];
        id_beat[arid[IdW-1:0]] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WATCHED BURSTS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                chosen;   // offered with its color
    logic                taken;
    logic                issued;   // taken while its slot was not dropped
    logic                ar_seen;
    logic [1:0]          len;
    logic [JobSlotW-1:0] slot;
    logic [SlotW-1:0]    ring;     // reorder slot, issues count modulo Slots
    logic [2:0]          count;    // beats delivered
    logic                done;     // last beat delivered
    logic                dropped;  // its slot was dropped while it was open
    logic                timed;    // reported by timeout_valid
  } watch_t;

  watch_t x;
  watch_t y;
  logic [SlotW-1:0] ring_next;
  logic x_dropped_now;
  logic y_dropped_now;
  logic x_timed_now;
  logic y_timed_now;
  logic timeout_real;

  assign x_chosen = x.chosen;
  assign x_taken = x.taken;
  assign y_chosen = y.chosen;
  assign x_dropped_now = x.dropped || (x.taken && drop_slot[x.slot]);
  assign y_dropped_now = y.dropped || (y.taken && drop_slot[y.slot]);
  assign timeout_real = timeout_valid && timeout_tag.client == ClientKey;
  assign x_timed_now = x.timed || (timeout_real && timeout_tag.info[1:0] == ColorX && x.issued);
  assign y_timed_now = y.timed || (timeout_real && timeout_tag.info[1:0] == ColorY && y.issued);

  function automatic watch_t watch_step(watch_t w, logic [1:0] color, logic [SlotW-1:0] ring,
                                        logic dropped_now, logic timed_now);
    watch_t n = w;
    if (request.valid && req_color == color) n.chosen = 1'b1;
    if (taken && req_color == color) begin
      n.taken = 1'b1;
      n.issued = issued;
      n.len = request.req.len;
      n.slot = request.req.tag.slot;
      n.ring = ring;
      n.dropped = !issued;
    end
    if (arvalid && arready_in && araddr[9:8] == color) n.ar_seen = 1'b1;
    if (beats.valid && beats.ready && beats.beat.tag.info[1:0] == color) begin
      n.count = w.count + 3'd1;
      if (beats.beat.last) n.done = 1'b1;
    end
    if (w.taken && !w.done && dropped_now) n.dropped = 1'b1;
    if (timed_now) n.timed = 1'b1;
    return n;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x <= '0;
      y <= '0;
      ring_next <= '0;
    end else begin
      x <= watch_step(x, ColorX, ring_next, x_dropped_now, x_timed_now);
      y <= watch_step(y, ColorY, ring_next, y_dropped_now, y_timed_now);
      if (issued) ring_next <= ring_next + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  rd_beat_t beat;
  logic [1:0] beat_color;
  logic [MarkW-1:0] beat_mark;
  logic [MarkW-1:0] wr_mark;
  logic [SlotW+1:0] wr_addr;
  logic x_resolved;
  logic [1:0] stray_seen;
  logic [3:0] stall;
  logic running_q;

  assign beat = beats.beat;
  assign beat_color = beat.tag.info[1:0];
  assign beat_mark = beat.data[MarkW-1:0];
  assign wr_mark = u_dut.u_data_ram.wr_data[MarkW-1:0];
  assign wr_addr = u_dut.u_data_ram.wr_addr;

  // a later burst may go once X has gone whole, was dropped, or timed out unseen
  assign x_resolved = x.done || x_dropped_now || (x_timed_now && x.count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stray_seen <= '0;
      stall <= '0;
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      stray_seen <= {stray_seen[0], r_take && stray};
      if (u_dut.head_ready && !u_dut.head_dropped && beats.ready && !beats.valid && !(|drop_slot))
        stall <= stall + 1'b1;
      else stall <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (started) begin
      // delivery: data of the tagged burst and beat, never a stray
      if (beats.valid) assert (beat_mark == {1'b0, beat_color, beat.beat});

      // X: every beat once, in order, only while neither dropped nor timed out
      if (beats.valid && beat_color == ColorX) begin
        assert (x.issued && !x.done && !x_dropped_now && !x_timed_now);
        assert (3'(beat.beat) == x.count);
      end

      // Y: issued after X, so delivered only once X is resolved
      if (beats.valid && beat_color == ColorY) begin
        assert (y.issued && !y.done && !y_dropped_now && !y_timed_now);
        assert (x_resolved);
        assert (3'(beat.beat) == y.count);
      end
    end

    if (started) begin
      if (beats.valid) assert (!drop_slot[beat.tag.slot]);
      if (beats.valid && beat_color == ColorX) begin
        assert (beat.tag.slot == x.slot);
        assert (beat.last == (beat.beat == x.len));
      end
      if (beats.valid && beat_color == ColorY) assert (beat.last == (beat.beat == y.len));

      // bursts reach the bus in issue order, once, and never for a dropped request
      if (arvalid && araddr[9:8] == ColorX) assert (x.issued && !x.ar_seen);
      if (arvalid && araddr[9:8] == ColorY) assert (y.issued && !y.ar_seen && (x.ar_seen || !x.issued));

      // quarantine: an ID owed by the memory, held ones included, is not reissued
      if (arvalid) begin
        assert (32'(arid) < Ids);
        assert (!owed[arid[IdW-1:0]]);
      end

      // the RAM takes only beats of a live burst into its own slot
      if (u_dut.u_data_ram.wr_en) begin
        assert (!wr_mark[MarkW-1]);
        assert (wr_mark[1:0] == wr_addr[1:0]);
        if (wr_mark[3:2] == ColorX) assert (!x_timed_now && wr_addr[SlotW+1:2] == x.ring);
        if (wr_mark[3:2] == ColorY) assert (!y_timed_now && wr_addr[SlotW+1:2] == y.ring);
      end

      // a timeout names an issued burst before any of its beats, or the waiting request
      if (timeout_real && timeout_tag.info[1:0] == ColorX) assert (x.chosen && x.count == '0);
      if (timeout_real && timeout_tag.info[1:0] == ColorY) assert (y.chosen && y.count == '0);

      // every stray is reported, and nothing else
      assert (stray_beat == stray_seen[1]);
      if (running_q) assert (rready);

      // a finished head reaches the output within the bound
      assert (stall < StallBound);
    end
  end


  // ---------------------------------------------------------------------------
  // COVERS
  // ---------------------------------------------------------------------------
  // The error paths that the checks above speak of are reachable.
  always_ff @(posedge clk) begin
    if (started) begin
      cover (beats.valid && beats.ready && beat_color == ColorY && beat.last && x.done);
      cover (beats.valid && beats.ready && beat_color == ColorY && x.dropped && x.count != '0);
      cover (beats.valid && beats.ready && beat_color == ColorY && x.timed);
      cover (r_take && !stray && u_dut.id_held[rid_index]);
      cover (r_take && stray && rid_in_pool && u_dut.issue && u_dut.id_pick == rid_index);
      cover (arvalid && arready_in && x.timed && y.issued);
      cover (timeout_real && timeout_tag.info[1:0] == ColorX && x.issued);
    end
  end

  // ---------------------------------------------------------------------------
  // LEMMAS
  // ---------------------------------------------------------------------------
  // Invariants of the port and the harness, asserted with the checks so that
  // k-induction closes. Each is a property of reachable states only.
  if (Lemmas) begin : g_lemmas
    localparam int unsigned OutDepth = 4;
    localparam int unsigned ArW = IdW + AxiAddrW + 2;

    rd_beat_t out_entry[OutDepth];  // oldest first
    logic [OutDepth-1:0] out_live;
    logic [IdW-1:0] ar_id[2];  // skid output, then spare
    logic [1:0] ar_color[2];
    logic [1:0] ar_len[2];
    logic [1:0] ar_valid;
    logic [Ids-1:0] ar_pending;
    logic [Ids-1:0] in_flight;
    logic r_real;
    logic [2:0] queued_beats[2];  // X and Y beats in the output queue
    logic [1:0] read_stage;  // X and Y beat in the RAM read stage
    logic [1:0] in_ring;  // X and Y live in the ring
    logic [1:0] watch_issued;
    logic [SlotW-1:0] watch_ring[2];
    logic [2:0] watch_count[2];
    logic [1:0] watch_len[2];
    logic [JobSlotW-1:0] watch_slot[2];
    logic [1:0] watch_dropped;
    logic [1:0] watch_timed;
    logic [1:0] watch_done;
    logic [2:0] queued_expect[JobSlots];

    always_comb begin
      for (int k = 0; k < OutDepth; k++) begin
        out_entry[k] = u_dut.u_out_fifo.entries[2'(u_dut.u_out_fifo.rd_ptr + 2'(k))];
        out_live[k] = 3'(k) < u_dut.u_out_fifo.count;
      end
      ar_valid = {u_dut.u_ar_skid.spare_valid, u_dut.u_ar_skid.out_valid};
      ar_id[0] = u_dut.u_ar_skid.out_data[ArW-1-:IdW];
      ar_id[1] = u_dut.u_ar_skid.spare_data[ArW-1-:IdW];
      ar_color[0] = u_dut.u_ar_skid.out_data[11:10];
      ar_color[1] = u_dut.u_ar_skid.spare_data[11:10];
      ar_len[0] = u_dut.u_ar_skid.out_data[1:0];
      ar_len[1] = u_dut.u_ar_skid.spare_data[1:0];
      r_real = u_dut.r_valid_q && !stray_seen[0];
      for (int i = 0; i < Ids; i++) begin
        ar_pending[i] = (ar_valid[0] && ar_id[0] == IdW'(i)) || (ar_valid[1] && ar_id[1] == IdW'(i));
        in_flight[i] = r_real && u_dut.r_id_q == AxiIdW'(i);
      end

      watch_issued = {y.issued, x.issued};
      watch_ring[0] = x.ring;
      watch_ring[1] = y.ring;
      watch_count[0] = x.count;
      watch_count[1] = y.count;
      watch_len[0] = x.len;
      watch_len[1] = y.len;
      watch_slot[0] = x.slot;
      watch_slot[1] = y.slot;
      watch_dropped = {y.dropped, x.dropped};
      watch_timed = {y_timed_now, x_timed_now};
      watch_done = {y.done, x.done};
      for (int w = 0; w < 2; w++) begin
        queued_beats[w] = '0;
        for (int k = 0; k < OutDepth; k++) begin
          if (out_live[k] && out_entry[k].tag.info[1:0] == 2'(w + 1)) queued_beats[w] = queued_beats[w] + 3'd1;
        end
        read_stage[w] = u_dut.rd_valid_q && u_dut.rd_tag_q.info[1:0] == 2'(w + 1);
        in_ring[w] = watch_issued[w] && u_dut.slot_live[watch_ring[w]] &&
            u_dut.slot_tag[watch_ring[w]].info[1:0] == 2'(w + 1);
      end
      for (int j = 0; j < JobSlots; j++) begin
        queued_expect[j] = 3'(u_dut.rd_valid_q && u_dut.rd_tag_q.slot == JobSlotW'(j));
        for (int k = 0; k < OutDepth; k++) begin
          if (out_live[k] && out_entry[k].tag.slot == JobSlotW'(j))
            queued_expect[j] = queued_expect[j] + 3'd1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (started) begin
        // ring
        assert (u_dut.used <= (SlotW + 1)'(Slots));
        assert (u_dut.tail == SlotW'(u_dut.head + u_dut.used));
        assert (ring_next == u_dut.tail);
        for (int s = 0; s < Slots; s++) begin
          assert (u_dut.slot_live[s] == ((SlotW + 1)'(SlotW'(s - u_dut.head)) < u_dut.used));
          if (u_dut.slot_live[s]) assert (u_dut.slot_tag[s].client == ClientKey);
          if (u_dut.slot_live[s] && !u_dut.slot_complete[s]) begin
            assert (u_dut.id_busy[u_dut.slot_id[s]]);
            assert (u_dut.id_slot[u_dut.slot_id[s]] == SlotW'(s));
          end
        end

        // IDs against the ring, the AR skid, the R stage and the memory
        if (u_dut.picked_q) assert (u_dut.id_busy[u_dut.picked_id_q] || u_dut.id_held[u_dut.picked_id_q]);
        if (ar_valid[0] && ar_valid[1]) assert (ar_id[0] != ar_id[1]);
        for (int a = 0; a < 2; a++) begin
          if (ar_valid[a]) begin
            assert (u_dut.id_busy[ar_id[a]] || u_dut.id_held[ar_id[a]]);
            assert (ar_len[a] == u_dut.id_len[ar_id[a]]);
            if (u_dut.id_busy[ar_id[a]])
              assert (ar_color[a] == u_dut.slot_tag[u_dut.id_slot[ar_id[a]]].info[1:0]);
            if (ar_color[a] == ColorX) assert (x.issued && !x.ar_seen);
            if (ar_color[a] == ColorY) assert (y.issued && !y.ar_seen);
          end
        end
        if (ar_valid[0] && ar_valid[1] && ar_color[0] == ColorY) assert (ar_color[1] != ColorX);
        if (ar_valid[0] && ar_valid[1] && ar_color[0] != '0) assert (ar_color[0] != ar_color[1]);
        for (int a = 0; a < 2; a++) if (ar_valid[a]) assert (ar_color[a] != 2'b11);
        for (int i = 0; i < Ids; i++) if (owed[i]) assert (id_color[i] != 2'b11);
        for (int i = 0; i < Ids; i++) begin
          for (int i2 = 0; i2 < i; i2++) begin
            if (owed[i] && owed[i2] && id_color[i] != '0) assert (id_color[i] != id_color[i2]);
          end
        end
        for (int i = 0; i < Ids; i++) begin
          assert (!(u_dut.id_busy[i] && u_dut.id_held[i]));
          if (u_dut.id_busy[i]) begin
            assert (u_dut.slot_live[u_dut.id_slot[i]]);
            assert (u_dut.slot_id[u_dut.id_slot[i]] == IdW'(i));
            assert (!u_dut.slot_complete[u_dut.id_slot[i]]);
            assert (u_dut.id_len[i] == u_dut.slot_len[u_dut.id_slot[i]]);
          end
          if (u_dut.id_busy[i] || u_dut.id_held[i]) begin
            if (owed[i]) begin
              assert (!ar_pending[i]);
              assert (id_len[i] == u_dut.id_len[i]);
              assert (id_beat[i] == u_dut.id_count[i] + 2'(in_flight[i]));
              assert (3'(u_dut.id_count[i]) + 3'(in_flight[i]) <= 3'(u_dut.id_len[i]));
              if (u_dut.id_busy[i])
                assert (id_color[i] == u_dut.slot_tag[u_dut.id_slot[i]].info[1:0]);
            end else if (ar_pending[i]) begin
              assert (u_dut.id_count[i] == '0 && !in_flight[i]);
            end else begin
              assert (in_flight[i] && u_dut.id_count[i] == u_dut.id_len[i]);
            end
          end else begin
            assert (!owed[i] && !ar_pending[i] && !in_flight[i]);
          end
          if (owed[i] && id_color[i] == ColorX) assert (x.ar_seen);
          if (owed[i] && id_color[i] == ColorY) assert (y.ar_seen);
        end
        if (r_real) begin
          assert (32'(u_dut.r_id_q) < Ids);
          assert (u_dut.r_data_q[MarkW-1] == 1'b0);
          assert (u_dut.r_data_q[1:0] == u_dut.id_count[u_dut.land_id]);
          if (u_dut.id_busy[u_dut.land_id])
            assert (u_dut.r_data_q[3:2] == u_dut.slot_tag[u_dut.id_slot[u_dut.land_id]].info[1:0]);
        end
        if (u_dut.r_valid_q && stray_seen[0]) begin
          assert (u_dut.r_data_q[MarkW-1] == 1'b1);
          assert (!u_dut.land_known);
        end

        // data RAM
        for (int s = 0; s < Slots; s++) begin
          for (int b = 0; b < SlotBeats; b++) begin
            if (u_dut.slot_live[s] && (u_dut.slot_complete[s] ? 2'(b) <= u_dut.slot_len[s] :
                2'(b) < u_dut.id_count[u_dut.slot_id[s]]))
              assert (u_dut.u_data_ram.g_model.mem[(SlotW+2)'({SlotW'(s), 2'(b)})][MarkW-1:0] ==
                  {1'b0, u_dut.slot_tag[s].info[1:0], 2'(b)});
          end
        end

        // delivery pipeline
        if (u_dut.deliver_beat != '0) begin
          assert (u_dut.used != '0 && u_dut.slot_complete[u_dut.head]);
          assert (u_dut.deliver_beat <= u_dut.slot_len[u_dut.head]);
        end
        if (u_dut.rd_valid_q)
          assert (u_dut.u_data_ram.rd_data[MarkW-1:0] ==
              {1'b0, u_dut.rd_tag_q.info[1:0], u_dut.rd_beat_q});
        assert (u_dut.u_out_fifo.count <= 3'(OutDepth));
        assert (u_dut.u_out_fifo.wr_ptr == 2'(u_dut.u_out_fifo.rd_ptr + u_dut.u_out_fifo.count));
        assert (32'(u_dut.u_out_fifo.count) + 32'(u_dut.rd_valid_q) <= OutDepth);
        for (int k = 0; k < OutDepth; k++) begin
          if (out_live[k])
            assert (out_entry[k].data[MarkW-1:0] ==
                {1'b0, out_entry[k].tag.info[1:0], out_entry[k].beat});
        end
        for (int j = 0; j < JobSlots; j++) assert (u_dut.queued[j] == queued_expect[j]);

        // watched bursts
        assert (!y.chosen || x.taken);
        if (req_hold) assert (hold_color != 2'b11);
        assert ((x.chosen && !x.taken) == (req_hold && hold_color == ColorX));
        assert ((y.chosen && !y.taken) == (req_hold && hold_color == ColorY));
        for (int w = 0; w < 2; w++) begin
          automatic watch_t v = (w == 0) ? x : y;
          if (v.taken) assert (v.chosen);
          if (v.issued || v.dropped) assert (v.taken);
          if (v.ar_seen || v.done || v.timed || v.count != '0) assert (v.issued);
          if (v.taken && !v.issued) assert (v.dropped);
          assert ((v.issued && !v.ar_seen) ==
              ((ar_valid[0] && ar_color[0] == 2'(w + 1)) || (ar_valid[1] && ar_color[1] == 2'(w + 1))));
          if (watch_timed[w]) assert (!in_ring[w]);
          for (int a = 0; a < 2; a++) begin
            if (ar_valid[a] && ar_color[a] == 2'(w + 1)) begin
              if (watch_timed[w]) assert (!u_dut.id_busy[ar_id[a]]);
              if (u_dut.id_busy[ar_id[a]]) assert (u_dut.id_slot[ar_id[a]] == watch_ring[w]);
            end
          end
          for (int i = 0; i < Ids; i++) begin
            if (owed[i] && id_color[i] == 2'(w + 1)) begin
              if (watch_timed[w]) assert (!u_dut.id_busy[i]);
              if (u_dut.id_busy[i]) assert (u_dut.id_slot[i] == watch_ring[w]);
            end
          end
        end
        for (int w = 0; w < 2; w++) begin
          for (int s = 0; s < Slots; s++) begin
            if (u_dut.slot_live[s] && u_dut.slot_tag[s].info[1:0] == 2'(w + 1)) begin
              assert (watch_issued[w] && watch_ring[w] == SlotW'(s));
              assert (u_dut.slot_tag[s].slot == watch_slot[w] && u_dut.slot_len[s] == watch_len[w]);
            end
          end
          for (int k = 0; k < OutDepth; k++) begin
            if (out_live[k] && out_entry[k].tag.info[1:0] == 2'(w + 1)) begin
              assert (watch_issued[w] && out_entry[k].tag.slot == watch_slot[w]);
              assert (out_entry[k].last == (out_entry[k].beat == watch_len[w]));
            end
          end
          if (read_stage[w]) begin
            assert (watch_issued[w] && u_dut.rd_tag_q.slot == watch_slot[w]);
            assert (u_dut.rd_last_q == (u_dut.rd_beat_q == watch_len[w]));
          end
          assert (watch_count[w] <= 3'(watch_len[w]) + 3'd1);
          if (in_ring[w]) assert (u_dut.slot_dropped[watch_ring[w]] == watch_dropped[w]);
          if (watch_dropped[w] && (queued_beats[w] != '0 || read_stage[w])) assert (drop_hold[watch_slot[w]]);
          if (watch_issued[w] && !watch_dropped[w]) begin
            assert (watch_done[w] == (watch_count[w] == 3'(watch_len[w]) + 3'd1));
            if (watch_timed[w]) begin
              assert (watch_count[w] == '0 && queued_beats[w] == '0 && !read_stage[w]);
            end else if (!in_ring[w]) begin
              assert (watch_count[w] + queued_beats[w] + 3'(read_stage[w]) == 3'(watch_len[w]) + 3'd1);
            end else if (u_dut.head == watch_ring[w]) begin
              assert (3'(u_dut.deliver_beat) == watch_count[w] + queued_beats[w] + 3'(read_stage[w]));
            end else begin
              assert (watch_count[w] == '0 && queued_beats[w] == '0 && !read_stage[w]);
            end
            if (read_stage[w]) assert (3'(u_dut.rd_beat_q) == watch_count[w] + queued_beats[w]);
            for (int k = 0; k < OutDepth; k++) begin
              if (out_live[k] && out_entry[k].tag.info[1:0] == 2'(w + 1)) begin
                automatic logic [2:0] earlier = '0;
                for (int m = 0; m < k; m++) begin
                  if (out_live[m] && out_entry[m].tag.info[1:0] == 2'(w + 1)) earlier = earlier + 3'd1;
                end
                assert (3'(out_entry[k].beat) == watch_count[w] + earlier);
              end
            end
          end
        end

        // X ahead of Y everywhere
        if (in_ring[0] && in_ring[1])
          assert (SlotW'(x.ring - u_dut.head) < SlotW'(y.ring - u_dut.head));
        if (queued_beats[1] != '0 || read_stage[1]) assert (!in_ring[0]);
        if (read_stage[0]) assert (queued_beats[1] == '0);
        for (int k = 0; k < OutDepth; k++) begin
          for (int m = 0; m < k; m++) begin
            if (out_live[k] && out_entry[k].tag.info[1:0] == ColorX)
              assert (out_entry[m].tag.info[1:0] != ColorY);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRAIN BOUND
  // ---------------------------------------------------------------------------
  // With every peer answering within Patience cycles, a dropped job slot
  // leaves the port within DrainBound cycles.
  if (Fair) begin : g_fair
    logic [3:0] id_wait[Ids];
    logic [3:0] ar_wait;
    logic [3:0] beat_wait;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < Ids; i++) id_wait[i] <= '0;
        ar_wait   <= '0;
        beat_wait <= '0;
      end else begin
        for (int i = 0; i < Ids; i++) begin
          if (!owed[i] || (r_take && !stray && rid_index == IdW'(i))) id_wait[i] <= '0;
          else id_wait[i] <= id_wait[i] + 1'b1;
        end
        ar_wait <= (arvalid && !arready_in) ? ar_wait + 1'b1 : '0;
        beat_wait <= (beats.valid && !beats.ready) ? beat_wait + 1'b1 : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (started) begin
        for (int i = 0; i < Ids; i++) assume (id_wait[i] < Patience);
        assume (ar_wait < Patience);
        assume (beat_wait < Patience);
      end
    end

    if (CheckDrain) begin : g_drain
      gxa_read_port_drain_fv #(
          .DrainBound(DrainBound)
      ) u_drain (
          .clk      (clk),
          .rst_n    (rst_n),
          .drop_slot(drop_slot),
          .slot_busy(slot_busy)
      );
    end
  end

endmodule
