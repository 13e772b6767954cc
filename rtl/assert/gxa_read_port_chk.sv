// Bus rules, ordering and progress of gxa_read_port, bound into every instance.
module gxa_read_port_chk
  import gxa_pkg::*;
#(
    parameter  int unsigned Ids   = PortIds,
    parameter  int unsigned Slots = PortSlots,
    localparam int unsigned IdW   = (Ids > 1) ? $clog2(Ids) : 1,
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic     req_valid,
    input logic     req_ready,
    input rd_req_t  req_payload,
    input logic     beat_valid,
    input logic     beat_ready,
    input rd_beat_t beat_payload,

    input logic [JobSlots-1:0] drop_slot,
    input logic [JobSlots-1:0] slot_busy,
    input logic                timeout_valid,
    input rd_tag_t             timeout_tag,
    input logic                stray_beat,
    input logic                idle,

    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [  AxiIdW-1:0] m_axi_arid,
    input logic [AxiAddrW-1:0] m_axi_araddr,
    input logic [         7:0] m_axi_arlen,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,
    input logic [  AxiIdW-1:0] m_axi_rid,
    input logic                m_axi_rlast,

    input logic             issue,
    input logic             retire,
    input logic             read_beat,
    input logic             read_last,
    input logic             head_ready,
    input logic             head_dropped,
    input logic             head_timeout,
    input logic [SlotW-1:0] head,
    input logic [SlotW-1:0] tail,
    input logic [  SlotW:0] used,
    input logic [Slots-1:0] slot_live,
    input logic [  Ids-1:0] id_busy,
    input logic [  Ids-1:0] id_held,
    input logic             land_busy,
    input logic [  IdW-1:0] land_id,
    input logic [SlotW-1:0] land_slot,
    input logic [Slots-1:0] slot_complete,
    input logic [  IdW-1:0] slot_id    [Slots]
);

  localparam int unsigned DeliverBound = 4;  // cycles from a ready head to its first beat
  localparam int unsigned Patience = 4;  // longest wait of a fast peer, cycles
  // cycles from a drop to slot_busy low while every peer stays within Patience
  localparam int unsigned DrainBound = Slots * SlotBeats * Patience + 16;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n
      |-> !m_axi_arvalid && !m_axi_rready && !req_ready && !beat_valid)
  else $error("read port offers or accepts a transfer in reset");

  // ---------------------------------------------------------------------------
  // AXI READ MASTER
  // ---------------------------------------------------------------------------
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else $error("AR dropped or changed before ARREADY");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < 8'd4 && 32'(m_axi_arid) < Ids)
  else $error("AR burst longer than 4 beats or ID out of the pool");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 7'(m_axi_araddr[11:6]) + 7'(m_axi_arlen) < 7'd64)
  else $error("AR burst crosses 4 KiB");

  a_req_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> 7'(req_payload.addr[11:6]) + 7'(req_payload.len) < 7'd64)
  else $error("request crosses 4 KiB");

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_rready)
  else $error("RREADY low out of reset");

  // an ID is owed from its AR handshake to its RLAST
  logic [Ids-1:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && 32'(m_axi_rid) < Ids) begin
        owed[m_axi_rid[IdW-1:0]] <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) owed[m_axi_arid[IdW-1:0]] <= 1'b1;
    end
  end

  // Held IDs stay owed until their late RLAST, so this also covers quarantine.
  a_id_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> !owed[m_axi_arid[IdW-1:0]])
  else $error("ID reissued while its burst or late response is outstanding");

  // ---------------------------------------------------------------------------
  // STRAY AND LATE BEATS
  // ---------------------------------------------------------------------------
  logic r_take;
  logic r_in_pool;
  logic r_outstanding;

  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_in_pool = 32'(m_axi_rid) < Ids;
  assign r_outstanding = r_in_pool && (id_busy[m_axi_rid[IdW-1:0]] || id_held[m_axi_rid[IdW-1:0]]);

  a_stray_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && !r_outstanding |=> !land_busy ##1 stray_beat)
  else $error("beat on an ID with nothing outstanding written or not reported");

  a_owed_not_stray :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && r_in_pool && owed[m_axi_rid[IdW-1:0]] |=> ##1 !stray_beat)
  else $error("beat on an owed ID reported as stray");

  a_land_in_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_busy |-> slot_live[land_slot] && !slot_complete[land_slot] && slot_id[land_slot] == land_id)
  else $error("beat written to a slot that its ID does not own");

  a_late_beat_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && r_in_pool && id_held[m_axi_rid[IdW-1:0]] |=> !land_busy)
  else $error("late beat on a held ID written to the data RAM");

  // ---------------------------------------------------------------------------
  // BEAT STREAM
  // ---------------------------------------------------------------------------
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready |=> (beat_valid && $stable(
      beat_payload
  )) || drop_slot[$past(
      beat_payload.tag.slot
  )])
  else $error("beat withdrawn without a drop of its slot");

  a_no_dropped_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> !drop_slot[beat_payload.tag.slot])
  else $error("beat of a dropped slot offered");

  // Beats of one burst leave as 0, 1, ... up to the last one. A drop can cut a
  // burst short, so the count restarts at the first beat after a drop.
  logic [1:0] next_beat;
  logic cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_beat <= '0;
      cut <= 1'b0;
    end else begin
      if (beat_valid && beat_ready) begin
        next_beat <= beat_payload.last ? '0 : beat_payload.beat + 1'b1;
        cut <= 1'b0;
      end
      if (|drop_slot) cut <= 1'b1;
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_payload.beat == next_beat || (cut && beat_payload.beat == '0))
  else $error("beat index out of sequence");

  // ---------------------------------------------------------------------------
  // REORDER RING
  // ---------------------------------------------------------------------------
  // Each issue gets a ghost number and every retire must take the oldest.
  logic [31:0] ghost_seq[Slots];
  logic [31:0] issued;
  logic [31:0] retired;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued  <= '0;
      retired <= '0;
    end else begin
      if (issue) begin
        ghost_seq[tail] <= issued;
        issued <= issued + 1;
      end
      if (retire) retired <= retired + 1;
    end
  end

  a_retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |-> slot_live[head] && ghost_seq[head] == retired)
  else $error("slot retired out of issue order");

  a_ring_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(used) == issued - retired && 32'(used) == $countones(
      slot_live
  ))
  else $error("ring count disagrees with issues and retires");

  a_issue_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !slot_live[tail])
  else $error("issue into a live slot");

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |-> (read_beat && read_last) ^ (head_ready && head_dropped) ^ head_timeout)
  else $error("retire for more than one reason");

  // A drop that starts inside the window hides the queued beats, so it ends the attempt.
  a_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n || (|drop_slot))
      head_ready && !head_dropped && beat_ready |-> ##[0:DeliverBound] beat_valid)
  else $error("ready head not delivered in time");

  a_read_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) read_beat |-> head_ready && !head_dropped)
  else $error("beat read from an unfinished or dropped slot");

  // ---------------------------------------------------------------------------
  // DELIVERY ORDER
  // ---------------------------------------------------------------------------
  // Every issued burst leaves whole and in issue order, or not at all once its
  // job slot is dropped or it times out. Entries of dropped and timed-out
  // bursts are marked gone and skipped.
  typedef struct {
    rd_tag_t    tag;
    logic [1:0] len;
    logic [31:0] number;
    logic [1:0] next_beat;
    logic       gone;
  } pending_t;

  pending_t pending[$];
  rd_tag_t timed_tag;  // the head burst in the cycle before
  logic timed_clean;  // and none of its beats had left
  int unsigned front;
  logic front_found;
  logic beat_in_order;
  int unsigned live_count;

  always_comb begin
    front_found = 1'b0;
    front = 0;
    live_count = 0;
    foreach (pending[i]) begin
      if (!pending[i].gone) begin
        if (!front_found) front = i;
        front_found = 1'b1;
        live_count++;
      end
    end
    beat_in_order = front_found && beat_payload.tag == pending[front].tag &&
        beat_payload.beat == pending[front].next_beat &&
        beat_payload.last == (pending[front].next_beat == pending[front].len);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      timed_clean <= 1'b0;
      foreach (pending[i]) begin
        if (pending[i].number == ghost_seq[head]) begin
          timed_tag <= pending[i].tag;
          timed_clean <= pending[i].next_beat == '0;
        end
      end
      if (beat_valid && beat_ready && front_found) begin
        if (beat_payload.last) pending[front].gone = 1'b1;
        else pending[front].next_beat = pending[front].next_beat + 1'b1;
      end
      foreach (pending[i]) begin
        if (drop_slot[pending[i].tag.slot]) pending[i].gone = 1'b1;
        if (head_timeout && pending[i].number == ghost_seq[head]) pending[i].gone = 1'b1;
      end
      while (pending.size() != 0 && pending[0].gone) void'(pending.pop_front());
      if (issue) pending.push_back('{req_payload.tag, req_payload.len, issued, 2'd0, 1'b0});
    end
  end

  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_ready |-> beat_in_order)
  else $error("beat delivered out of issue order, twice, or for a dropped or timed-out burst");

  a_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> live_count == 0)
  else $error("port idle with %0d issued bursts never delivered", live_count);

  // A timeout names a burst that timed out before any of its beats left, or
  // the request that waits for an ID.
  a_timeout_names_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout_valid |-> ($past(head_timeout) && timed_clean && timeout_tag == timed_tag) ||
      (req_valid && req_payload.tag == timeout_tag))
  else $error("timeout names no burst that timed out unseen and no waiting request");

  // bursts reach the AR channel in issue order, and only issued ones
  logic [AxiAddrW+1:0] ar_expected[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_expected.delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready && ar_expected.size() != 0) void'(ar_expected.pop_front());
      if (issue) ar_expected.push_back({req_payload.addr, req_payload.len});
    end
  end

  a_ar_in_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> ar_expected.size() != 0 &&
      ar_expected[0] == {m_axi_araddr, m_axi_arlen[1:0]})
  else $error("AR out of issue order or never issued");

  // ---------------------------------------------------------------------------
  // DRAIN
  // ---------------------------------------------------------------------------
  // A dropped job slot leaves the port within DrainBound cycles while the
  // memory answers every owed ID, the AR channel and the client within
  // Patience cycles. A slower peer ends the check for that drop.
  logic [7:0] id_wait[Ids];
  logic [7:0] ar_wait;
  logic [7:0] beat_wait;
  logic peers_fast;
  logic [JobSlots-1:0] drain_fair;
  logic [15:0] drain_wait[JobSlots];

  always_comb begin
    peers_fast = (ar_wait < Patience) && (beat_wait < Patience);
    for (int i = 0; i < Ids; i++) if (id_wait[i] >= Patience) peers_fast = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Ids; i++) id_wait[i] <= '0;
      ar_wait <= '0;
      beat_wait <= '0;
      drain_fair <= '0;
      for (int j = 0; j < JobSlots; j++) drain_wait[j] <= '0;
    end else begin
      for (int i = 0; i < Ids; i++) begin
        if (!owed[i] || (r_take && m_axi_rid[IdW-1:0] == IdW'(i) && r_in_pool)) id_wait[i] <= '0;
        else if (id_wait[i] != '1) id_wait[i] <= id_wait[i] + 1'b1;
      end
      ar_wait <= (m_axi_arvalid && !m_axi_arready && ar_wait != '1) ? ar_wait + 1'b1 : '0;
      beat_wait <= (beat_valid && !beat_ready && beat_wait != '1) ? beat_wait + 1'b1 : '0;
      for (int j = 0; j < JobSlots; j++) begin
        if (drop_slot[j] && slot_busy[j]) begin
          if (drain_wait[j] != '1) drain_wait[j] <= drain_wait[j] + 1'b1;
          if (!peers_fast) drain_fair[j] <= 1'b0;
        end else begin
          drain_wait[j] <= '0;
          drain_fair[j] <= peers_fast;
        end
      end
    end
  end

  for (genvar j = 0; j < JobSlots; j++) begin : g_drain
    a_drop_drains :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_fair[j] && peers_fast |-> drain_wait[j] < DrainBound)
    else $error("dropped job slot %0d still busy after %0d cycles", j, drain_wait[j]);
  end

  // ---------------------------------------------------------------------------
  // SIDE SIGNALS
  // ---------------------------------------------------------------------------
  a_pulses_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({timeout_valid, stray_beat}))
  else $error("timeout or stray pulse unknown");

endmodule

bind gxa_read_port gxa_read_port_chk #(
    .Ids  (Ids),
    .Slots(Slots)
) u_read_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (request.valid),
    .req_ready    (request.ready),
    .req_payload  (request.req),
    .beat_valid   (beat_out.valid),
    .beat_ready   (beat_out.ready),
    .beat_payload (beat_out.beat),
    .drop_slot    (drop_slot),
    .slot_busy    (slot_busy),
    .timeout_valid(timeout_valid),
    .timeout_tag  (timeout_tag),
    .stray_beat   (stray_beat),
    .idle         (idle),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .issue        (issue),
    .retire       (retire),
    .read_beat    (read_beat),
    .read_last    (read_last),
    .head_ready   (head_ready),
    .head_dropped (head_dropped),
    .head_timeout (head_timeout),
    .head         (head),
    .tail         (tail),
    .used         (used),
    .slot_live    (slot_live),
    .id_busy      (id_busy),
    .id_held      (id_held),
    .land_busy    (land_busy),
    .land_id      (land_id),
    .land_slot    (land_slot),
    .slot_complete(slot_complete),
    .slot_id      (slot_id)
);
