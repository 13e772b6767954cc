// Goethite-XATTN top level with flat AXI ports.
module gxa_top
  import gxa_pkg::*;
  import gxa_gather_pkg::GroupBeatW;
  import gxa_gather_pkg::ScaleEntryW;
  import gxa_gather_pkg::StreamW;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE SLAVE
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [          3:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // READ MASTER 0
    output logic                 m0_axi_arvalid,
    input  logic                 m0_axi_arready,
    output logic [   AxiIdW-1:0] m0_axi_arid,
    output logic [ AxiAddrW-1:0] m0_axi_araddr,
    output logic [          7:0] m0_axi_arlen,
    output logic [          2:0] m0_axi_arsize,
    output logic [          1:0] m0_axi_arburst,
    output logic [          3:0] m0_axi_arcache,
    output logic [          2:0] m0_axi_arprot,
    input  logic                 m0_axi_rvalid,
    output logic                 m0_axi_rready,
    input  logic [   AxiIdW-1:0] m0_axi_rid,
    input  logic [ AxiDataW-1:0] m0_axi_rdata,
    input  logic [          1:0] m0_axi_rresp,
    input  logic                 m0_axi_rlast,
    input  logic [AxiRuserW-1:0] m0_axi_ruser,

    // READ MASTER 1
    output logic                 m1_axi_arvalid,
    input  logic                 m1_axi_arready,
    output logic [   AxiIdW-1:0] m1_axi_arid,
    output logic [ AxiAddrW-1:0] m1_axi_araddr,
    output logic [          7:0] m1_axi_arlen,
    output logic [          2:0] m1_axi_arsize,
    output logic [          1:0] m1_axi_arburst,
    output logic [          3:0] m1_axi_arcache,
    output logic [          2:0] m1_axi_arprot,
    input  logic                 m1_axi_rvalid,
    output logic                 m1_axi_rready,
    input  logic [   AxiIdW-1:0] m1_axi_rid,
    input  logic [ AxiDataW-1:0] m1_axi_rdata,
    input  logic [          1:0] m1_axi_rresp,
    input  logic                 m1_axi_rlast,
    input  logic [AxiRuserW-1:0] m1_axi_ruser,

    // WRITE MASTER
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,

    output logic irq
);

  localparam int unsigned IdleUnits = 8;

  // ---------------------------------------------------------------------------
  // INTERFACES
  // ---------------------------------------------------------------------------
  gxa_job_if job ();
  gxa_result_if reject_result ();
  gxa_result_if job_result ();
  gxa_record_if record ();

  gxa_rd_req_if desc_req ();
  gxa_rd_req_if gather_req0 ();
  gxa_rd_req_if gather_req1 ();
  gxa_rd_req_if port0_req ();
  gxa_rd_beat_if port_beats[2] ();
  gxa_rd_beat_if port0_clients[4] ();  // descriptor, neighbor list, query, key
  gxa_rd_beat_if port1_clients[2] ();  // query, value

  gxa_fill_if key_fill ();
  gxa_fill_if value_fill ();
  gxa_tile_wr_if key_wr ();
  gxa_tile_wr_if value_wr ();
  gxa_query_rd_if query_rd ();
  gxa_tile_rd_if key_rd ();
  gxa_tile_rd_if value_side_rd ();
  gxa_tile_rd_if value_rd ();

  gxa_ticket_if tickets ();
  gxa_score_if scores ();
  gxa_prob_if probs ();
  gxa_drain_if drains ();
  gxa_out_if outputs ();

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  // registers and rings
  logic ctrl_enable;
  logic enable_set;
  logic [63:0] job_base;
  logic [4:0] job_size;
  logic [15:0] job_tail;
  logic [63:0] cpl_base;
  logic [4:0] cpl_size;
  logic [15:0] cpl_head;
  logic [31:0] timeout_cycles;
  logic abort_valid;
  logic [31:0] abort_seq;
  logic [1:0] irq_enable;
  logic [1:0] irq_clear;
  logic [1:0] irq_status;
  logic busy;
  logic abort_hit;
  logic cpl_full;
  logic [15:0] job_head;
  logic [15:0] cpl_tail;
  logic [31:0] cur_seq;
  logic [31:0] next_seq;
  logic [31:0] cnt_jobs;
  logic [31:0] cnt_errors;
  logic [31:0] cnt_dropped_writes;
  logic job_pending;
  logic [63:0] job_desc_addr;
  logic [15:0] job_ring_index;
  logic job_fetch;
  logic cpl_advance;
  logic [63:0] cpl_record_addr;
  logic cpl_phase;
  logic [2:0] cpl_free;
  logic record_done;
  logic record_error;

  // descriptors and completion
  logic alloc;
  logic [31:0] alloc_seq;
  logic alloc_ready;
  logic desc_valid;
  logic desc_ready;
  logic [DescBytes*8-1:0] desc_bytes;
  logic [31:0] desc_seq;
  logic [JobSlotW-1:0] desc_slot;
  logic [15:0] desc_ring_index;
  logic desc_read_error;
  logic [7:0] desc_read_detail;
  logic desc_retire;
  logic [JobSlots-1:0] abort_mask;
  logic [JobSlots-1:0] room;

  // job broadcast
  logic job_start;
  desc_t job_desc;
  logic [JobSlotW-1:0] job_slot;
  logic flush;
  logic job_decided;
  logic gather_idle;
  logic query_idle;
  logic dequant_idle;
  logic score_idle;
  logic softmax_idle;
  logic acc_idle;
  logic normalizer_idle;
  logic write_idle;

  // read ports
  logic [JobSlots-1:0] drop_slot;
  logic [1:0][JobSlots-1:0] slot_busy;
  logic [1:0] timeout_valid;
  rd_tag_t [1:0] timeout_tag;
  logic [1:0] stray_beat;
  logic [1:0] port_idle;

  // gather, query buffer and tile buffers
  logic [1:0] scale_release_valid;
  logic [1:0][ScaleEntryW-1:0] scale_release_entry;
  logic [MaxGroups-1:0] group_free;
  logic [1:0] query_reserve_valid;
  logic [1:0][GroupW-1:0] query_reserve_group;
  logic [1:0][GroupBeatW-1:0] query_reserve_beats;
  logic stream_valid;
  logic [StreamW-1:0] stream_tokens;
  logic [15:0] gather_masked_nbrs;
  fp32_t gather_bias[MaxNeighbors];
  fp32_t [MaxNeighbors-1:0] nbr_bias;
  logic query_error;
  logic [7:0] query_error_detail;

  // results of the compute units
  logic [31:0] masked_rows;
  logic [15:0] scale_masked_nbrs;
  logic [MaxHeads-1:0] no_context;
  logic nonfinite_used;
  logic query_nonfinite;
  logic result_nonfinite;
  logic writes_done;
  logic write_error;
  logic [1:0] write_error_resp;

  // ---------------------------------------------------------------------------
  // REGISTERS, RINGS, COMPLETION AND INTERRUPT
  // ---------------------------------------------------------------------------
  gxa_csr u_csr (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .ctrl_enable       (ctrl_enable),
      .enable_set        (enable_set),
      .job_base          (job_base),
      .job_size          (job_size),
      .job_tail          (job_tail),
      .cpl_base          (cpl_base),
      .cpl_size          (cpl_size),
      .cpl_head          (cpl_head),
      .timeout_cycles    (timeout_cycles),
      .abort_valid       (abort_valid),
      .abort_seq         (abort_seq),
      .irq_enable        (irq_enable),
      .irq_clear         (irq_clear),
      .busy              (busy),
      .abort_hit         (abort_hit),
      .cpl_full          (cpl_full),
      .job_head          (job_head),
      .cpl_tail          (cpl_tail),
      .cur_seq           (cur_seq),
      .next_seq          (next_seq),
      .irq_status        (irq_status),
      .cnt_jobs          (cnt_jobs),
      .cnt_errors        (cnt_errors),
      .cnt_dropped_writes(cnt_dropped_writes),
      .stray_beat        (stray_beat)
  );

  gxa_ring_ctrl u_ring_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .enable_set     (enable_set),
      .job_base       (job_base),
      .job_size       (job_size),
      .job_tail       (job_tail),
      .cpl_base       (cpl_base),
      .cpl_size       (cpl_size),
      .cpl_head       (cpl_head),
      .job_pending    (job_pending),
      .job_desc_addr  (job_desc_addr),
      .job_ring_index (job_ring_index),
      .next_seq       (next_seq),
      .job_fetch      (job_fetch),
      .cpl_advance    (cpl_advance),
      .cpl_record_addr(cpl_record_addr),
      .cpl_phase      (cpl_phase),
      .cpl_free       (cpl_free),
      .job_head       (job_head),
      .cpl_tail       (cpl_tail)
  );

  gxa_completion u_completion (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc          (alloc),
      .alloc_seq      (alloc_seq),
      .alloc_ready    (alloc_ready),
      .reject_result  (reject_result),
      .job_result     (job_result),
      .record         (record),
      .cpl_record_addr(cpl_record_addr),
      .cpl_phase      (cpl_phase),
      .cpl_free       (cpl_free),
      .cpl_advance    (cpl_advance),
      .abort_valid    (abort_valid),
      .abort_seq      (abort_seq),
      .abort_mask     (abort_mask),
      .abort_hit      (abort_hit),
      .room           (room),
      .job_start      (job_start),
      .job_slot       (job_slot),
      .job_decided    (job_decided),
      .cur_seq        (cur_seq),
      .enable_set     (enable_set),
      .busy           (busy),
      .cpl_full       (cpl_full),
      .record_done    (record_done),
      .record_error   (record_error),
      .cnt_jobs       (cnt_jobs),
      .cnt_errors     (cnt_errors)
  );

  gxa_irq u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .record_done (record_done),
      .record_error(record_error),
      .irq_enable  (irq_enable),
      .irq_clear   (irq_clear),
      .irq_status  (irq_status),
      .irq         (irq)
  );

  // ---------------------------------------------------------------------------
  // DESCRIPTORS
  // ---------------------------------------------------------------------------
  gxa_desc_fetch u_desc_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_pending       (job_pending),
      .job_desc_addr     (job_desc_addr),
      .job_ring_index    (job_ring_index),
      .next_seq          (next_seq),
      .job_fetch         (job_fetch),
      .alloc_ready       (alloc_ready),
      .alloc             (alloc),
      .alloc_seq         (alloc_seq),
      .rd_req            (desc_req),
      .rd_beat           (port0_clients[0]),
      .desc_timeout_valid(timeout_valid[0]),
      .desc_timeout_tag  (timeout_tag[0]),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc_bytes        (desc_bytes),
      .desc_seq          (desc_seq),
      .desc_slot         (desc_slot),
      .desc_ring_index   (desc_ring_index),
      .desc_read_error   (desc_read_error),
      .desc_read_detail  (desc_read_detail),
      .desc_retire       (desc_retire)
  );

  gxa_desc_check u_desc_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_bytes      (desc_bytes),
      .desc_seq        (desc_seq),
      .desc_slot       (desc_slot),
      .desc_ring_index (desc_ring_index),
      .desc_read_error (desc_read_error),
      .desc_read_detail(desc_read_detail),
      .job             (job),
      .reject          (reject_result),
      .desc_retire     (desc_retire)
  );

  // ---------------------------------------------------------------------------
  // SEQUENCER
  // ---------------------------------------------------------------------------
  gxa_sequencer #(
      .IdleUnits(IdleUnits)
  ) u_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .job(job),
      .room(room),
      .abort_mask(abort_mask),
      .job_result(job_result),
      .job_start(job_start),
      .job_desc(job_desc),
      .job_slot(job_slot),
      .flush(flush),
      .job_decided(job_decided),
      .unit_idle({
        gather_idle,
        query_idle,
        dequant_idle,
        score_idle,
        softmax_idle,
        acc_idle,
        normalizer_idle,
        write_idle
      }),
      .stream_valid(stream_valid),
      .stream_tokens(stream_tokens),
      .gather_masked_nbrs(gather_masked_nbrs),
      .tickets(tickets),
      .scale_masked_nbrs(scale_masked_nbrs),
      .masked_rows(masked_rows),
      .no_context(no_context),
      .row_nonfinite(nonfinite_used),
      .query_nonfinite(query_nonfinite),
      .result_nonfinite(result_nonfinite),
      .query_error(query_error),
      .query_error_detail(query_error_detail),
      .writes_done(writes_done),
      .write_error(write_error),
      .write_error_resp(write_error_resp),
      .timeout_tag(timeout_tag),
      .timeout_valid(timeout_valid),
      .slot_busy(slot_busy),
      .drop_slot(drop_slot)
  );

  // ---------------------------------------------------------------------------
  // READ PORTS
  // ---------------------------------------------------------------------------
  gxa_req_arb u_port0_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .first (desc_req),
      .second(gather_req0),
      .out   (port0_req)
  );

  gxa_read_port u_read_port0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (port0_req),
      .beat_out      (port_beats[0]),
      .drop_slot     (drop_slot),
      .slot_busy     (slot_busy[0]),
      .timeout_cycles(timeout_cycles),
      .timeout_valid (timeout_valid[0]),
      .timeout_tag   (timeout_tag[0]),
      .stray_beat    (stray_beat[0]),
      .idle          (port_idle[0]),
      .m_axi_arvalid (m0_axi_arvalid),
      .m_axi_arready (m0_axi_arready),
      .m_axi_arid    (m0_axi_arid),
      .m_axi_araddr  (m0_axi_araddr),
      .m_axi_arlen   (m0_axi_arlen),
      .m_axi_arsize  (m0_axi_arsize),
      .m_axi_arburst (m0_axi_arburst),
      .m_axi_arcache (m0_axi_arcache),
      .m_axi_arprot  (m0_axi_arprot),
      .m_axi_rvalid  (m0_axi_rvalid),
      .m_axi_rready  (m0_axi_rready),
      .m_axi_rid     (m0_axi_rid),
      .m_axi_rdata   (m0_axi_rdata),
      .m_axi_rresp   (m0_axi_rresp),
      .m_axi_rlast   (m0_axi_rlast),
      .m_axi_ruser   (m0_axi_ruser)
  );

  gxa_read_port u_read_port1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (gather_req1),
      .beat_out      (port_beats[1]),
      .drop_slot     (drop_slot),
      .slot_busy     (slot_busy[1]),
      .timeout_cycles(timeout_cycles),
      .timeout_valid (timeout_valid[1]),
      .timeout_tag   (timeout_tag[1]),
      .stray_beat    (stray_beat[1]),
      .idle          (port_idle[1]),
      .m_axi_arvalid (m1_axi_arvalid),
      .m_axi_arready (m1_axi_arready),
      .m_axi_arid    (m1_axi_arid),
      .m_axi_araddr  (m1_axi_araddr),
      .m_axi_arlen   (m1_axi_arlen),
      .m_axi_arsize  (m1_axi_arsize),
      .m_axi_arburst (m1_axi_arburst),
      .m_axi_arcache (m1_axi_arcache),
      .m_axi_arprot  (m1_axi_arprot),
      .m_axi_rvalid  (m1_axi_rvalid),
      .m_axi_rready  (m1_axi_rready),
      .m_axi_rid     (m1_axi_rid),
      .m_axi_rdata   (m1_axi_rdata),
      .m_axi_rresp   (m1_axi_rresp),
      .m_axi_rlast   (m1_axi_rlast),
      .m_axi_ruser   (m1_axi_ruser)
  );

  gxa_beat_demux #(
      .Port(0)
  ) u_port0_demux (
      .beats  (port_beats[0]),
      .clients(port0_clients)
  );

  gxa_beat_demux #(
      .Port(1)
  ) u_port1_demux (
      .beats  (port_beats[1]),
      .clients(port1_clients)
  );

  // ---------------------------------------------------------------------------
  // GATHER AND QUERY BUFFER
  // ---------------------------------------------------------------------------
  gxa_gather u_gather (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_start          (job_start),
      .job_desc           (job_desc),
      .job_slot           (job_slot),
      .flush              (flush),
      .idle               (gather_idle),
      .req0               (gather_req0),
      .req1               (gather_req1),
      .nbr_beat           (port0_clients[1]),
      .key_fill           (key_fill),
      .value_fill         (value_fill),
      .scale_release_valid(scale_release_valid),
      .scale_release_entry(scale_release_entry),
      .group_free         (group_free),
      .query_reserve_valid(query_reserve_valid),
      .query_reserve_group(query_reserve_group),
      .query_reserve_beats(query_reserve_beats),
      .stream_valid       (stream_valid),
      .stream_tokens      (stream_tokens),
      .masked_neighbors   (gather_masked_nbrs),
      .nbr_bias           (gather_bias)
  );

  for (genvar nbr = 0; nbr < MaxNeighbors; nbr++) begin : g_bias
    assign nbr_bias[nbr] = gather_bias[nbr];
  end

  gxa_query_buf u_query_buf (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_dim          (job_desc.head_dim),
      .query_count       (job_desc.pass_rows),
      .job_slot          (job_slot),
      .flush             (flush),
      .idle              (query_idle),
      .query_beat0       (port0_clients[2]),
      .query_beat1       (port1_clients[0]),
      .reserve_valid     (query_reserve_valid),
      .reserve_group     (query_reserve_group),
      .reserve_beats     (query_reserve_beats),
      .group_free        (group_free),
      .query_rd          (query_rd),
      .query_error       (query_error),
      .query_error_detail(query_error_detail)
  );

  // ---------------------------------------------------------------------------
  // DEQUANTIZE AND TILE BUFFER
  // ---------------------------------------------------------------------------
  logic key_dequant_idle;
  logic value_dequant_idle;

  gxa_dequant #(
      .IsValue(1'b0)
  ) u_key_dequant (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           (job_desc),
      .job_slot           (job_slot),
      .job_start          (job_start),
      .flush              (flush),
      .idle               (key_dequant_idle),
      .beat_in            (port0_clients[3]),
      .tile_wr            (key_wr),
      .scale_release_valid(scale_release_valid[0]),
      .scale_release_entry(scale_release_entry[0])
  );

  gxa_dequant #(
      .IsValue(1'b1)
  ) u_value_dequant (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           (job_desc),
      .job_slot           (job_slot),
      .job_start          (job_start),
      .flush              (flush),
      .idle               (value_dequant_idle),
      .beat_in            (port1_clients[1]),
      .tile_wr            (value_wr),
      .scale_release_valid(scale_release_valid[1]),
      .scale_release_entry(scale_release_entry[1])
  );

  assign dequant_idle = key_dequant_idle && value_dequant_idle;

  gxa_tile_buf u_tile_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .fill_key     (key_fill),
      .fill_value   (value_fill),
      .wr_key       (key_wr),
      .wr_value     (value_wr),
      .rd_key       (key_rd),
      .rd_value_side(value_side_rd),
      .rd_value     (value_rd)
  );

  // ---------------------------------------------------------------------------
  // SCORE ARRAY, SOFTMAX, ACCUMULATOR AND NORMALIZER
  // ---------------------------------------------------------------------------
  gxa_score_array u_score_array (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job_start),
      .job_desc        (job_desc),
      .flush           (flush),
      .idle            (score_idle),
      .nbr_bias        (nbr_bias),
      .ticket_in       (tickets),
      .query_rd        (query_rd),
      .key_rd          (key_rd),
      .value_rd        (value_side_rd),
      .score_out       (scores),
      .masked_rows     (masked_rows),
      .masked_neighbors(scale_masked_nbrs),
      .no_context_mask (no_context),
      .nonfinite_used  (nonfinite_used)
  );

  gxa_softmax u_softmax (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_start(job_start),
      .job_desc (job_desc),
      .flush    (flush),
      .idle     (softmax_idle),
      .score_in (scores),
      .prob_out (probs)
  );

  gxa_value_acc u_value_acc (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (job_start),
      .job_desc   (job_desc),
      .job_slot   (job_slot),
      .flush      (flush),
      .idle       (acc_idle),
      .prob_stream(probs),
      .tile       (value_rd),
      .drain      (drains)
  );

  // a non-finite query element reaches the record through the normalizer
  gxa_normalizer u_normalizer (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job_start),
      .job_desc        (job_desc),
      .job_slot        (job_slot),
      .flush           (flush),
      .idle            (normalizer_idle),
      .drain           (drains),
      .out             (outputs),
      .nonfinite_result(result_nonfinite),
      .nonfinite_input (query_nonfinite)
  );

  // ---------------------------------------------------------------------------
  // WRITE MASTER
  // ---------------------------------------------------------------------------
  gxa_write_master u_write_master (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .out               (outputs),
      .record            (record),
      .job_start         (job_start),
      .job_desc          (job_desc),
      .job_slot          (job_slot),
      .flush             (flush),
      .writes_done       (writes_done),
      .write_error       (write_error),
      .write_error_resp  (write_error_resp),
      .idle              (write_idle),
      .cnt_dropped_writes(cnt_dropped_writes)
  );

  // the read ports report drain through slot_busy instead
  logic unused_port_idle;
  assign unused_port_idle = ^port_idle;

endmodule
