// Descriptor reads from the job ring, in ring order.
module gxa_desc_fetch
  import gxa_pkg::*;
#(
    parameter int unsigned FetchAhead = 2  // descriptors fetched ahead of the running job
) (
    input logic clk,
    input logic rst_n,

    // job ring
    input  logic                job_pending,
    input  logic [AxiAddrW-1:0] job_desc_addr,
    input  logic [        15:0] job_ring_index,
    input  logic [        31:0] next_seq,
    output logic                job_fetch,

    // completion queue entry
    input  logic        alloc_ready,
    output logic        alloc,
    output logic [31:0] alloc_seq,

    // read port 0
          gxa_rd_req_if.client  rd_req,
          gxa_rd_beat_if.client rd_beat,
    input logic                 desc_timeout_valid,
    input rd_tag_t              desc_timeout_tag,

    // to the descriptor check
    output logic                   desc_valid,
    input  logic                   desc_ready,
    output logic [DescBytes*8-1:0] desc_bytes,
    output logic [           31:0] desc_seq,
    output logic [   JobSlotW-1:0] desc_slot,
    output logic [           15:0] desc_ring_index,
    output logic                   desc_read_error,
    output logic [            7:0] desc_read_detail,
    input  logic                   desc_retire        // a descriptor left the check
);

  localparam int unsigned AheadW = $clog2(FetchAhead + 1);
  localparam int unsigned PendingW = 32 + 16;
  localparam int unsigned OutW = DescBytes * 8 + 32 + 16 + 1 + 8;

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  // The limit on descriptors ahead also bounds the two queues below, so a
  // descriptor beat never waits and never stalls the port's other clients.
  logic [AheadW-1:0] ahead;
  logic              fetch_go;
  logic              pending_in_ready;

  assign fetch_go  = !rd_req.valid && job_pending && alloc_ready && (ahead < AheadW'(FetchAhead));
  assign job_fetch = fetch_go;
  assign alloc     = fetch_go;
  assign alloc_seq = next_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead        <= '0;
      rd_req.valid <= 1'b0;
    end else begin
      ahead <= ahead + AheadW'(fetch_go) - AheadW'(desc_retire);
      if (fetch_go) rd_req.valid <= 1'b1;
      else if (rd_req.ready) rd_req.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_go) begin
      rd_req.req.addr       <= job_desc_addr;
      rd_req.req.len        <= 2'd1;
      rd_req.req.tag.slot   <= next_seq[JobSlotW-1:0];
      rd_req.req.tag.client <= ClientDesc;
      rd_req.req.tag.info   <= RdInfoW'(job_ring_index);
    end
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTORS IN FLIGHT
  // ---------------------------------------------------------------------------
  logic                pending_valid;
  logic [PendingW-1:0] pending_data;
  logic [        31:0] pending_seq;
  logic [        15:0] pending_ring_index;
  logic                finish;
  logic [  AheadW-1:0] pending_count;

  gxa_fifo #(
      .Width(PendingW),
      .Depth(FetchAhead)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_go),
      .in_ready (pending_in_ready),
      .in_data  ({next_seq, job_ring_index}),
      .out_valid(pending_valid),
      .out_ready(finish),
      .out_data (pending_data),
      .count    (pending_count)
  );

  assign {pending_seq, pending_ring_index} = pending_data;

  // ---------------------------------------------------------------------------
  // BEATS
  // ---------------------------------------------------------------------------
  logic                beat_take;
  logic                beat_bad;
  logic [         7:0] beat_detail;
  logic                timeout_take;
  logic                stray;
  logic [AxiDataW-1:0] low_half;
  logic                error_q;
  logic [         7:0] detail_q;
  logic                error_now;
  logic [         7:0] detail_now;

  assign rd_beat.ready = 1'b1;
  assign beat_take = rd_beat.valid && pending_valid && rd_beat.beat.tag.client == ClientDesc &&
      rd_beat.beat.tag.slot == pending_seq[JobSlotW-1:0];
  assign stray = rd_beat.valid && !beat_take;

  // SLVERR and DECERR take their own code, poison only on an OKAY beat
  assign beat_bad = rd_beat.beat.resp[1] || rd_beat.beat.poison;
  always_comb begin
    unique case (rd_beat.beat.resp)
      RespSlverr: beat_detail = DetailReadSlverr;
      RespDecerr: beat_detail = DetailReadDecerr;
      default:    beat_detail = DetailReadPoison;
    endcase
  end

  // A timeout names the oldest burst of the port. A beat of the same burst in
  // the same cycle wins, because the port delivers no beat after a timeout.
  assign timeout_take = desc_timeout_valid && !beat_take && pending_valid &&
      desc_timeout_tag.client == ClientDesc && desc_timeout_tag.slot == pending_seq[JobSlotW-1:0];

  assign finish = (beat_take && rd_beat.beat.last) || timeout_take;

  always_comb begin
    error_now  = error_q;
    detail_now = detail_q;
    if (!error_q && beat_take && beat_bad) begin
      error_now  = 1'b1;
      detail_now = beat_detail;
    end else if (!error_q && timeout_take) begin
      error_now  = 1'b1;
      detail_now = DetailReadTimeout;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_q  <= 1'b0;
      detail_q <= '0;
    end else if (finish) begin
      error_q  <= 1'b0;
      detail_q <= '0;
    end else begin
      error_q  <= error_now;
      detail_q <= detail_now;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && !rd_beat.beat.last) low_half <= rd_beat.beat.data;
  end

  // ---------------------------------------------------------------------------
  // OUTPUT QUEUE
  // ---------------------------------------------------------------------------
  logic              out_in_ready;
  logic [  OutW-1:0] out_data;
  logic [AheadW-1:0] out_count;

  gxa_fifo #(
      .Width(OutW),
      .Depth(FetchAhead)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(finish),
      .in_ready(out_in_ready),
      .in_data({
        rd_beat.beat.data, low_half, pending_seq, pending_ring_index, error_now, detail_now
      }),
      .out_valid(desc_valid),
      .out_ready(desc_ready),
      .out_data(out_data),
      .count(out_count)
  );

  assign {desc_bytes, desc_seq, desc_ring_index, desc_read_error, desc_read_detail} = out_data;
  assign desc_slot = desc_seq[JobSlotW-1:0];

  // queue status and the stray flag are watched by the bound checker only
  logic unused_status;
  assign unused_status = ^{pending_count, out_count, pending_in_ready, out_in_ready, stray,
                           desc_timeout_tag.info};

endmodule
