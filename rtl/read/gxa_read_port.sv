// AXI4 read master that returns bursts in issue order from a reorder buffer.
module gxa_read_port
  import gxa_pkg::*;
#(
    parameter int unsigned Ids = PortIds,
    parameter int unsigned Slots = PortSlots,
    localparam int unsigned IdW = (Ids > 1) ? $clog2(Ids) : 1,
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned BeatAddrW = SlotW + 2
) (
    input logic clk,
    input logic rst_n,

    gxa_rd_req_if.port  request,
    gxa_rd_beat_if.port beat_out,

    input  logic    [JobSlots-1:0] drop_slot,
    output logic    [JobSlots-1:0] slot_busy,
    input  logic    [        31:0] timeout_cycles,
    output logic                   timeout_valid,
    output rd_tag_t                timeout_tag,
    output logic                   stray_beat,
    output logic                   idle,

    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,
    output logic [   AxiIdW-1:0] m_axi_arid,
    output logic [ AxiAddrW-1:0] m_axi_araddr,
    output logic [          7:0] m_axi_arlen,
    output logic [          2:0] m_axi_arsize,
    output logic [          1:0] m_axi_arburst,
    output logic [          3:0] m_axi_arcache,
    output logic [          2:0] m_axi_arprot,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,
    input  logic [   AxiIdW-1:0] m_axi_rid,
    input  logic [ AxiDataW-1:0] m_axi_rdata,
    input  logic [          1:0] m_axi_rresp,
    input  logic                 m_axi_rlast,
    input  logic [AxiRuserW-1:0] m_axi_ruser
);

  localparam int unsigned OutDepth = 4;  // covers the RAM read latency at full rate
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned ArW = IdW + AxiAddrW + 2;
  localparam int unsigned SideW = 3;  // resp and poison of a beat

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic running;
  logic [31:0] now;

  logic [Ids-1:0] id_busy;
  logic [Ids-1:0] id_held;  // timed out, waiting for the late response
  logic [SlotW-1:0] id_slot[Ids];
  logic [1:0] id_count[Ids];
  logic [1:0] id_len[Ids];

  rd_tag_t slot_tag[Slots];
  logic [1:0] slot_len[Slots];
  logic [IdW-1:0] slot_id[Slots];
  logic [31:0] slot_stamp[Slots];
  logic [Slots-1:0] slot_live;
  logic [Slots-1:0] slot_complete;
  logic [Slots-1:0] slot_dropped;
  logic [SlotW-1:0] head;
  logic [SlotW-1:0] tail;
  logic [SlotW:0] used;

  // ---------------------------------------------------------------------------
  // REQUEST AND ID ALLOCATION
  // ---------------------------------------------------------------------------
  logic [Ids-1:0] id_free;
  logic id_found;
  logic [IdW-1:0] id_pick;
  logic req_dropped;
  logic slot_free;
  logic ar_in_ready;
  logic issue;

  assign id_free = ~(id_busy | id_held);

  always_comb begin
    id_found = 1'b0;
    id_pick  = '0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (id_free[i]) begin
        id_found = 1'b1;
        id_pick  = IdW'(i);
      end
    end
  end

  assign req_dropped = drop_slot[request.req.tag.slot];
  assign slot_free = (used != (SlotW + 1)'(Slots));
  assign request.ready = running && (req_dropped || (id_found && slot_free && ar_in_ready));
  assign issue = request.valid && request.ready && !req_dropped;

  // AR CHANNEL
  logic ar_out_valid;
  logic [ArW-1:0] ar_out_data;
  logic [IdW-1:0] ar_id;

  gxa_skid #(
      .Width(ArW)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (ar_in_ready),
      .in_data  ({id_pick, request.req.addr, request.req.len}),
      .out_valid(ar_out_valid),
      .out_ready(m_axi_arready),
      .out_data (ar_out_data)
  );

  assign ar_id = ar_out_data[ArW-1-:IdW];
  assign m_axi_arvalid = ar_out_valid;
  assign m_axi_arid = AxiIdW'(ar_id);
  assign m_axi_araddr = ar_out_data[2+:AxiAddrW];
  assign m_axi_arlen = 8'(ar_out_data[1:0]);
  assign m_axi_arsize = 3'd6;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'd0;

  // ---------------------------------------------------------------------------
  // R CHANNEL AND LANDING
  // ---------------------------------------------------------------------------
  // RREADY stays high out of reset because every issued burst owns a whole
  // slot of the data RAM, so a beat never waits for the consumer.
  logic r_valid_q;
  logic [AxiIdW-1:0] r_id_q;
  logic [AxiDataW-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic r_poison_q;

  assign m_axi_rready = running;

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid_q <= 1'b0;
    else r_valid_q <= m_axi_rvalid && m_axi_rready;
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r_id_q <= m_axi_rid;
      r_data_q <= m_axi_rdata;
      r_resp_q <= m_axi_rresp;
      r_poison_q <= m_axi_ruser[0];
    end
  end

  logic [IdW-1:0] land_id;
  logic land_known;
  logic land_busy;
  logic land_last;
  logic [SlotW-1:0] land_slot;
  logic [BeatAddrW-1:0] land_addr;

  // An ID taken by the issue in the cycle a beat arrived on it was free when
  // the beat arrived, so that beat is a stray and not part of the new burst.
  logic picked_q;
  logic [IdW-1:0] picked_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) picked_q <= 1'b0;
    else picked_q <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) picked_id_q <= id_pick;
  end

  assign land_id = r_id_q[IdW-1:0];
  assign land_known = r_valid_q && (32'(r_id_q) < Ids) && !id_free[land_id] &&
      !(picked_q && picked_id_q == land_id);
  assign land_busy = land_known && id_busy[land_id];
  assign land_last = (id_count[land_id] == id_len[land_id]);
  assign land_slot = id_slot[land_id];
  assign land_addr = {land_slot, id_count[land_id]};

  // ---------------------------------------------------------------------------
  // TIMER
  // ---------------------------------------------------------------------------
  // Only the head burst is timed, from the cycle its request was taken. With
  // the ring empty, a request that is offered and not taken (no free ID, or AR
  // stalled) is timed from the cycle it was first offered, so a port whose IDs
  // are all held still ends jobs. With TIMEOUT = T > 0:
  //   burst taken in cycle c0, head from cycle h:
  //     head_timeout in cycle max(c0 + T + 1, h + 2)
  //   request first offered in cycle o0, ring empty from cycle w:
  //     wait_timeout in cycle max(o0 + T + 1, w + 3)
  // timeout_valid follows one cycle later. A beat landing on the head burst in
  // its firing cycle wins, and the timeout is taken in the next cycle if the
  // burst is still open.
  //
  // Ages are now - stamp modulo 2^32. Each stamp also counts how many multiples
  // of 2^31 the counter has passed since, and an age of 2^32 or more reads as
  // 2^32 - 1 instead of wrapping. A burst left open over a long stretch with the
  // timer off therefore fires as soon as the timer is turned on.
  logic crossing;
  logic [1:0] slot_cross[Slots];
  logic offered_q;
  logic [31:0] offer_stamp;
  logic [1:0] offer_cross;
  logic waiting;
  logic waiting_q;
  logic wait_reported;
  logic head_open;
  logic sel_valid_q;
  logic sel_wait_q;
  logic [SlotW-1:0] sel_head_q;
  logic [31:0] sel_stamp_q;
  logic [1:0] sel_cross_q;
  logic [31:0] sel_age;
  logic over_q;
  logic over_wait_q;
  logic [SlotW-1:0] over_head_q;
  logic head_timeout;
  logic wait_timeout;
  logic head_dropped;

  assign crossing = (now[30:0] == '1);
  assign waiting = running && (used == '0) && request.valid && !request.ready;
  assign head_open = (used != '0) && !slot_complete[head];
  assign head_dropped = slot_dropped[head] || drop_slot[slot_tag[head].slot];

  function automatic logic [1:0] cross_step(logic [1:0] count, logic step);
    return (step && count != 2'd3) ? count + 2'd1 : count;
  endfunction

  // stamp of the request on offer
  always_ff @(posedge clk) begin
    if (!rst_n) offered_q <= 1'b0;
    else offered_q <= request.valid && !request.ready;
  end

  always_ff @(posedge clk) begin
    if (request.valid && !offered_q) begin
      offer_stamp <= now;
      offer_cross <= {1'b0, crossing};
    end else begin
      offer_cross <= cross_step(offer_cross, crossing);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < Slots; s++) slot_cross[s] <= cross_step(slot_cross[s], crossing);
    if (issue) slot_cross[tail] <= {1'b0, crossing};
  end

  // select, then compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      over_q <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= waiting;
      sel_valid_q <= head_open || (waiting && waiting_q);
      over_q <= sel_valid_q && (timeout_cycles != '0) && (sel_age >= timeout_cycles);
    end
  end

  always_ff @(posedge clk) begin
    sel_wait_q  <= !head_open;
    sel_head_q  <= head;
    sel_stamp_q <= head_open ? slot_stamp[head] : offer_stamp;
    sel_cross_q <= cross_step(head_open ? slot_cross[head] : offer_cross, crossing);
    over_wait_q <= sel_wait_q;
    over_head_q <= sel_head_q;
  end

  always_comb begin
    sel_age = now - sel_stamp_q;
    if (sel_cross_q == 2'd3 || (sel_cross_q == 2'd2 && !sel_age[31])) sel_age = '1;
  end

  assign head_timeout = over_q && !over_wait_q && head_open && (head == over_head_q) &&
      !(land_busy && (land_slot == head));
  assign wait_timeout = over_q && over_wait_q && waiting && waiting_q && !wait_reported;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_reported <= 1'b0;
      timeout_valid <= 1'b0;
    end else begin
      if (!waiting) wait_reported <= 1'b0;
      else if (wait_timeout) wait_reported <= 1'b1;
      timeout_valid <= (head_timeout && !head_dropped) || wait_timeout;
    end
  end

  always_ff @(posedge clk) begin
    if (head_timeout) timeout_tag <= slot_tag[head];
    else if (wait_timeout) timeout_tag <= request.req.tag;
  end

  // ---------------------------------------------------------------------------
  // DELIVERY
  // ---------------------------------------------------------------------------
  logic [1:0] deliver_beat;
  logic head_ready;
  logic [OutCountW-1:0] out_count;
  logic out_space;
  logic out_credit;
  logic read_beat;
  logic read_last;
  logic discard_head;
  logic retire;
  logic rd_valid_q;
  rd_tag_t rd_tag_q;
  logic [1:0] rd_beat_q;
  logic rd_last_q;
  logic [AxiDataW-1:0] ram_data;
  logic [SideW-1:0] ram_side;

  assign head_ready = (used != '0) && slot_complete[head];
  assign out_credit = out_space && ((32'(out_count) + 32'(rd_valid_q)) < OutDepth);
  assign read_beat = head_ready && !head_dropped && out_credit;
  assign read_last = (deliver_beat == slot_len[head]);
  assign discard_head = head_ready && head_dropped;
  assign retire = (read_beat && read_last) || discard_head || head_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deliver_beat <= '0;
      rd_valid_q   <= 1'b0;
    end else begin
      if (retire) deliver_beat <= '0;
      else if (read_beat) deliver_beat <= deliver_beat + 1'b1;
      rd_valid_q <= read_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (read_beat) begin
      rd_tag_q  <= slot_tag[head];
      rd_beat_q <= deliver_beat;
      rd_last_q <= read_last;
    end
  end

  // DATA RAM
  gxa_ram_1r1w #(
      .Depth(Slots * SlotBeats),
      .Width(AxiDataW)
  ) u_data_ram (
      .clk    (clk),
      .rd_en  (read_beat),
      .rd_addr({head, deliver_beat}),
      .rd_data(ram_data),
      .wr_en  (land_busy),
      .wr_addr(land_addr),
      .wr_data(r_data_q)
  );

  gxa_ram_1r1w #(
      .Depth(Slots * SlotBeats),
      .Width(SideW)
  ) u_side_ram (
      .clk    (clk),
      .rd_en  (read_beat),
      .rd_addr({head, deliver_beat}),
      .rd_data(ram_side),
      .wr_en  (land_busy),
      .wr_addr(land_addr),
      .wr_data({r_resp_q, r_poison_q})
  );

  // OUTPUT QUEUE
  // A queued beat whose slot is dropped is popped without being offered, so
  // beat_out.valid can fall without a handshake for a dropped slot only.
  rd_beat_t out_in;
  rd_beat_t out_head;
  logic out_valid;
  logic out_ready;
  logic out_dropped;

  always_comb begin
    out_in.data = ram_data;
    out_in.tag = rd_tag_q;
    out_in.beat = rd_beat_q;
    out_in.last = rd_last_q;
    out_in.resp = ram_side[2:1];
    out_in.poison = ram_side[0];
  end

  gxa_fifo #(
      .Width($bits(rd_beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid_q),
      .in_ready (out_space),
      .in_data  (out_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign out_dropped = drop_slot[out_head.tag.slot];
  assign beat_out.valid = out_valid && !out_dropped;
  assign beat_out.beat = out_head;
  assign out_ready = beat_out.ready || out_dropped;

  // beats of each job slot between the RAM read and the output
  logic [2:0] queued[JobSlots];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned j = 0; j < JobSlots; j++) queued[j] <= '0;
    end else begin
      for (int unsigned j = 0; j < JobSlots; j++) begin
        queued[j] <= queued[j]
            + 3'(read_beat && (slot_tag[head].slot == JobSlotW'(j)))
            - 3'(out_valid && out_ready && (out_head.tag.slot == JobSlotW'(j)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ID AND SLOT TABLES
  // ---------------------------------------------------------------------------
  // In one cycle the issue takes a free ID, the landing beat touches a busy or
  // held ID and a timeout holds the head ID, so the three never meet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
      id_held <= '0;
    end else begin
      if (issue) id_busy[id_pick] <= 1'b1;
      if (land_known && land_last) begin
        id_busy[land_id] <= 1'b0;
        id_held[land_id] <= 1'b0;
      end
      if (head_timeout) begin
        id_busy[slot_id[head]] <= 1'b0;
        id_held[slot_id[head]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      id_slot[id_pick]  <= tail;
      id_count[id_pick] <= '0;
      id_len[id_pick]   <= request.req.len;
    end
    if (land_known && !land_last) id_count[land_id] <= id_count[land_id] + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_live <= '0;
      slot_complete <= '0;
      slot_dropped <= '0;
      head <= '0;
      tail <= '0;
      used <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slot_live[s] && drop_slot[slot_tag[s].slot]) slot_dropped[s] <= 1'b1;
      end
      if (land_busy && land_last) slot_complete[land_slot] <= 1'b1;
      if (retire) begin
        slot_live[head] <= 1'b0;
        head <= head + 1'b1;
      end
      if (issue) begin
        slot_live[tail] <= 1'b1;
        slot_complete[tail] <= 1'b0;
        slot_dropped[tail] <= 1'b0;
        tail <= tail + 1'b1;
      end
      used <= used + (SlotW + 1)'(issue) - (SlotW + 1)'(retire);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      slot_tag[tail] <= request.req.tag;
      slot_len[tail] <= request.req.len;
      slot_id[tail] <= id_pick;
      slot_stamp[tail] <= now;
    end
  end

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      now <= '0;
      stray_beat <= 1'b0;
    end else begin
      running <= 1'b1;
      now <= now + 1'b1;
      stray_beat <= r_valid_q && !land_known;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < JobSlots; j++) begin
      slot_busy[j] = (queued[j] != '0);
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slot_live[s] && (slot_tag[s].slot == JobSlotW'(j))) slot_busy[j] = 1'b1;
      end
    end
  end

  assign idle = (used == '0) && !rd_valid_q && (out_count == '0);

endmodule
