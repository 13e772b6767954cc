// Normalizer: acc x (1/l) per query, output format, full output beats with their address.
module gxa_normalizer
  import gxa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOB BROADCAST
    input  logic                job_start,
    input  desc_t               job_desc,
    input  logic [JobSlotW-1:0] job_slot,
    input  logic                flush,
    output logic                idle,

    gxa_drain_if.sink  drain,
    gxa_out_if.source  out,

    // JOB FLAGS, cleared at job_start
    output logic nonfinite_result,
    output logic nonfinite_input
);

  localparam int unsigned RecipLatency = 6;
  localparam int unsigned Depth = RecipLatency + 1;  // recip, then the multiply
  localparam int unsigned SegmentElems = AxiDataW / 32;
  localparam int unsigned SegmentW = (DimLanes / SegmentElems > 1) ?
      $clog2(DimLanes / SegmentElems) : 1;
  localparam int unsigned OffsetW = 32;

  typedef struct packed {
    logic                     nan_row;  // flagged query
    logic                     zero_row;  // l is zero
    logic                     qflag_input;
    logic                     qflag_result;
    logic                     odd_segment;
    logic                     job_last;
    logic [OffsetW-1:0]       offset;  // bytes from out_base of this segment
  } beat_t;

  // ---------------------------------------------------------------------------
  // JOB SHAPE
  // ---------------------------------------------------------------------------
  logic pooled, bf16_out;
  logic [7:0] rows;
  logic [SegmentW:0] segments;  // 16-element segments of a row

  always_comb begin
    pooled = job_desc.mode != ModeAttention;
    bf16_out = job_desc.out_fmt == OutBf16;
    rows = pooled ? 8'd1 : job_desc.pass_rows;
    segments = (SegmentW + 1)'(job_desc.head_dim >> 4);
  end

  // ---------------------------------------------------------------------------
  // ENTRY
  // ---------------------------------------------------------------------------
  logic advance;
  logic keep;
  logic [31:0] query;
  logic [OffsetW-1:0] element;
  beat_t entry;
  logic row_end;

  assign drain.ready = advance && rst_n;

  always_comb begin
    query = 32'(drain.ticket.group) * QueryLanes + 32'(drain.lane);
    keep = drain.ticket.slot == job_slot && 32'(drain.segment) < 32'(segments) &&
        (pooled ? (query == 0) : (query < 32'(rows)));
    element = ((32'(drain.ticket.head) * 32'(rows) + (pooled ? 32'd0 : query)) *
               32'(job_desc.head_dim)) + 32'(drain.segment) * SegmentElems;

    entry = '0;
    entry.nan_row = drain.qflag_input || drain.qflag_result;
    entry.zero_row = drain.sum[30:0] == '0;
    entry.qflag_input = drain.qflag_input;
    entry.qflag_result = drain.qflag_result;
    entry.odd_segment = drain.segment[0];
    row_end = 32'(drain.segment) + 1 == 32'(segments);
    entry.job_last = row_end && drain.ticket.last_head && drain.ticket.last_tile &&
        (pooled ? 1'b1 : (query + 1 == 32'(rows)));
    entry.offset = bf16_out ? element << 1 : element << 2;
  end

  // ---------------------------------------------------------------------------
  // RECIPROCAL AND DELAY LINE
  // ---------------------------------------------------------------------------
  fp32_t recip;
  logic [Depth-1:0] valid_pipe;
  beat_t [Depth-1:0] beat_pipe;
  fp32_t [Depth-2:0][SegmentElems-1:0] acc_pipe;

  gxa_recip u_recip (
      .clk(clk),
      .en (advance),
      .x  (drain.sum),
      .y  (recip)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) valid_pipe <= '0;
    else if (advance) valid_pipe <= {valid_pipe[Depth-2:0], drain.valid && keep};
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      beat_pipe <= {beat_pipe[Depth-2:0], entry};
      acc_pipe  <= {acc_pipe[Depth-3:0], drain.acc};
    end
  end

  // ---------------------------------------------------------------------------
  // SCALE
  // ---------------------------------------------------------------------------
  fp32_t [SegmentElems-1:0] scaled;

  for (genvar k = 0; k < SegmentElems; k++) begin : g_scale
    gxa_fp32_mul #(
        .Subnormals(1'b1)
    ) u_mul (
        .clk    (clk),
        .en     (advance),
        .a      (acc_pipe[Depth-2][k]),
        .b      (recip),
        .product(scaled[k])
    );
  end

  // ---------------------------------------------------------------------------
  // FORMAT
  // ---------------------------------------------------------------------------
  function automatic bf16_t to_bf16(fp32_t value);
    logic round_up;
    if (value[30:23] == 8'hff && value[22:0] != '0) return Bf16QuietNan;
    round_up = value[15] && (value[14:0] != '0 || value[16]);
    return value[31:16] + 16'(round_up);
  endfunction

  beat_t last_beat;
  logic last_valid;
  fp32_t [SegmentElems-1:0] element_fp32;
  bf16_t [SegmentElems-1:0] element_bf16;
  logic [SegmentElems-1:0] element_nonfinite;
  logic [AxiDataW/2-1:0] low_half;
  logic [AxiDataW/2-1:0] low_half_q;

  assign last_beat  = beat_pipe[Depth-1];
  assign last_valid = valid_pipe[Depth-1];

  always_comb begin
    for (int k = 0; k < SegmentElems; k++) begin
      if (last_beat.nan_row) element_fp32[k] = Fp32QuietNan;
      else if (last_beat.zero_row) element_fp32[k] = '0;
      else element_fp32[k] = scaled[k];
      element_bf16[k] = last_beat.nan_row ? Bf16QuietNan : to_bf16(element_fp32[k]);
      element_nonfinite[k] = bf16_out ? !bf16_is_finite(element_bf16[k]) :
          !fp32_is_finite(element_fp32[k]);
    end
    low_half = element_bf16;
  end

  // ---------------------------------------------------------------------------
  // OUTPUT BEAT
  // ---------------------------------------------------------------------------
  logic emit;

  // BF16 rows pair two segments into one beat, the even one in the low half
  assign emit = last_valid && (!bf16_out || last_beat.odd_segment);
  assign advance = !out.valid || out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out.valid <= 1'b0;
    end else if (advance) begin
      out.valid <= emit;
    end
  end

  // The beat address is added up a stage early, beside the multiply, because
  // the 64-bit sum did not fit behind the output select. A BF16 beat starts
  // at its even segment.
  logic [OffsetW-1:0] next_offset;
  logic [AxiAddrW-1:0] last_addr;
  logic unused_last_offset;

  assign next_offset = bf16_out ? beat_pipe[Depth-2].offset - OffsetW'(AxiDataW / 16) :
      beat_pipe[Depth-2].offset;
  assign unused_last_offset = ^last_beat.offset;

  always_ff @(posedge clk) begin
    if (advance) last_addr <= job_desc.out_base + AxiAddrW'(next_offset);
  end

  always_ff @(posedge clk) begin
    if (advance && last_valid && bf16_out && !last_beat.odd_segment) low_half_q <= low_half;
    if (advance && emit) begin
      out.slot <= job_slot;
      out.job_last <= last_beat.job_last;
      out.addr <= last_addr;
      if (bf16_out) out.data <= {low_half, low_half_q};
      else out.data <= element_fp32;
    end
  end

  // ---------------------------------------------------------------------------
  // JOB FLAGS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      nonfinite_result <= 1'b0;
      nonfinite_input  <= 1'b0;
    end else if (advance && last_valid) begin
      if (last_beat.qflag_input) nonfinite_input <= 1'b1;
      if (last_beat.qflag_result || (!last_beat.nan_row && (|element_nonfinite)))
        nonfinite_result <= 1'b1;
    end
  end

  assign idle = !(|valid_pipe) && !out.valid;

endmodule
