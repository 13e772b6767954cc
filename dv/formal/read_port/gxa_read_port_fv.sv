// Formal harness of the read port reorder buffer at 4 IDs and 4 slots.
module gxa_read_port_fv
  import gxa_pkg::*;
#(
    parameter int unsigned Ids = 4,
    parameter int unsigned Slots = 4,
    parameter bit CheckOrder = 1'b1,  // 0 keeps the progress bound alone
    localparam int unsigned IdW = (Ids > 1) ? $clog2(Ids) : 1
) (
    input logic clk,

    // free inputs of the solver
    input logic                req_valid_in,
    input logic [         1:0] req_len_in,
    input logic [JobSlotW-1:0] req_slot_in,
    input logic                beat_ready_in,
    input logic                arready_in,
    input logic                rvalid_in,
    input logic [  AxiIdW-1:0] rid_in,
    input logic [         1:0] rresp_in,
    input logic                ruser_in
);

  localparam int unsigned SeqW = 4;
  localparam int unsigned StallBound = 4;  // cycles a ready head may wait for its first beat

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
      .drop_slot     ('0),
      .slot_busy     (slot_busy),
      .timeout_cycles('0),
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
  // CLIENT
  // ---------------------------------------------------------------------------
  // Each request carries its issue number in the tag and the address, and
  // holds until taken.
  logic [SeqW-1:0] next_seq;
  logic req_hold;
  logic [1:0] hold_len;
  logic [JobSlotW-1:0] hold_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq <= '0;
      req_hold <= 1'b0;
    end else begin
      req_hold  <= request.valid && !request.ready;
      hold_len  <= request.req.len;
      hold_slot <= request.req.tag.slot;
      if (request.valid && request.ready) next_seq <= next_seq + 1'b1;
    end
  end

  assign request.valid = rst_n && (req_valid_in || req_hold);
  assign request.req.len = req_hold ? hold_len : req_len_in;
  assign request.req.tag.slot = req_hold ? hold_slot : req_slot_in;
  assign request.req.tag.client = ClientKey;
  assign request.req.tag.info = RdInfoW'(next_seq);
  assign request.req.addr = AxiAddrW'({next_seq, 8'h00});
  assign beats.ready = beat_ready_in;

  // ---------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------
  // Beats of one ID come in order, any ID may go next, and the data names the
  // burst and the beat. Strays are left to simulation.
  logic [Ids-1:0] owed;
  logic [SeqW-1:0] id_seq[Ids];
  logic [1:0] id_len[Ids];
  logic [1:0] id_beat[Ids];
  logic [IdW-1:0] rid_index;

  assign rid_index = rid_in[IdW-1:0];
  assign rvalid = rst_n && rvalid_in && (rid_in < AxiIdW'(Ids)) && owed[rid_index];
  assign rid = rid_in;
  assign rdata = AxiDataW'({id_seq[rid_index], id_beat[rid_index]});
  assign rlast = (id_beat[rid_index] == id_len[rid_index]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      if (rvalid && rready) begin
        id_beat[rid_index] <= id_beat[rid_index] + 1'b1;
        if (rlast) owed[rid_index] <= 1'b0;
      end
      if (arvalid && arready_in) begin
        owed[arid[IdW-1:0]] <= 1'b1;
        id_seq[arid[IdW-1:0]] <= araddr[8+:SeqW];
        id_len[arid[IdW-1:0]] <= arlen[1:0];
        id_beat[arid[IdW-1:0]] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  logic [SeqW-1:0] expect_seq;
  logic [1:0] expect_beat;
  logic [1:0] issued_len[1<<SeqW];
  logic [SeqW:0] outstanding;
  logic [3:0] stall;
  rd_beat_t beat;

  assign beat = beats.beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_seq <= '0;
      expect_beat <= '0;
      outstanding <= '0;
      stall <= '0;
    end else begin
      if (request.valid && request.ready) issued_len[next_seq] <= request.req.len;
      outstanding <= outstanding + (SeqW + 1)'(request.valid && request.ready)
          - (SeqW + 1)'(beats.valid && beats.ready && beat.last);
      if (beats.valid && beats.ready) begin
        expect_beat <= beat.last ? '0 : expect_beat + 1'b1;
        if (beat.last) expect_seq <= expect_seq + 1'b1;
      end
      if (u_dut.head_ready && beats.ready && !beats.valid) stall <= stall + 1'b1;
      else stall <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (started && CheckOrder) begin
      if (beats.valid) begin
        // issue order and beat order
        assert (beat.tag.info[SeqW-1:0] == expect_seq);
        assert (beat.beat == expect_beat);
        // data and length of the burst, so nothing swapped, lost or repeated
        assert (beat.data[SeqW+1:0] == {expect_seq, expect_beat});
        assert (beat.last == (expect_beat == issued_len[expect_seq]));
        assert (outstanding != '0);
      end
      // no ID reused while its burst is owed
      if (arvalid && arready_in) assert (!owed[arid[IdW-1:0]]);
      // ring slots plus beats retired into the output queue and the RAM read
      assert (32'(outstanding) <= Slots + 5);
    end
    // a finished head reaches the output within the bound
    if (started) assert (stall < StallBound);
  end

endmodule
