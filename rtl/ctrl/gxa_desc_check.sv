// Descriptor decode and checks, in the order of their detail codes.
module gxa_desc_check
  import gxa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // from the descriptor fetch
    input  logic                   desc_valid,
    output logic                   desc_ready,
    input  logic [DescBytes*8-1:0] desc_bytes,
    input  logic [           31:0] desc_seq,
    input  logic [   JobSlotW-1:0] desc_slot,
    input  logic [           15:0] desc_ring_index,
    input  logic                   desc_read_error,
    input  logic [            7:0] desc_read_detail,

           gxa_job_if.source    job,         // checked descriptor to the sequencer
           gxa_result_if.source reject,      // DESC_INVALID and DESC_READ_ERROR
    output logic                desc_retire
);

  localparam int unsigned ReservedLsb = 'h54 * 8;
  localparam int unsigned ChecksW = 16;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [63:0] field64(logic [DescBytes*8-1:0] bytes, int unsigned offset);
    return bytes[offset*8+:64];
  endfunction

  function automatic logic [31:0] field32(logic [DescBytes*8-1:0] bytes, int unsigned offset);
    return bytes[offset*8+:32];
  endfunction

  function automatic desc_t decode(logic [DescBytes*8-1:0] bytes);
    desc_t        d;
    logic  [31:0] shape;
    shape           = field32(bytes, DescOffShape);
    d.query_base    = field64(bytes, DescOffQueryBase);
    d.nbr_base      = field64(bytes, DescOffNbrBase);
    d.table_base    = field64(bytes, DescOffTableBase);
    d.out_base      = field64(bytes, DescOffOutBase);
    d.out_size      = field64(bytes, DescOffOutSize);
    d.chunk_stride  = field32(bytes, DescOffChunkStride);
    d.head_stride   = field32(bytes, DescOffHeadStride);
    d.row_stride    = field32(bytes, DescOffRowStride);
    d.value_offset  = field32(bytes, DescOffValueOffset);
    d.kscale_offset = field32(bytes, DescOffKscaleOffset);
    d.vscale_offset = field32(bytes, DescOffVscaleOffset);
    d.score_scale   = field32(bytes, DescOffScoreScale);
    d.table_bound   = field32(bytes, DescOffTableBound);
    d.tag           = field32(bytes, DescOffTag);
    d.query_count   = shape[7:0];
    d.head_count    = shape[15:8];
    d.head_dim      = shape[23:16];
    d.nbr_count     = shape[31:24];
    d.chunk_len     = bytes[DescOffFormat*8+:9];
    d.kv_fmt        = kv_fmt_e'(bytes[DescOffFormat*8+16+:3]);
    d.out_fmt       = out_fmt_e'(bytes[DescOffFormat*8+20]);
    d.mode          = mode_e'(bytes[DescOffFormat*8+24+:2]);
    d.bias_en       = bytes[DescOffFormat*8+28];
    d.nan_propagate = bytes[DescOffFormat*8+29];
    d.group_size_m1 = bytes[DescOffFormat*8+DescFormatGroupLsb+:4];
    d.pass_heads    = '0;
    d.pass_rows     = '0;
    d.pass_count    = '0;
    d.group_passes  = '0;
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // PIPELINE CONTROL
  // ---------------------------------------------------------------------------
  logic decode_valid;
  logic flags_valid;
  logic out_valid;
  logic out_pass;
  logic out_take;
  logic out_load;
  logic flags_load;
  logic decode_load;
  logic out_free;
  logic flags_free;

  assign out_take    = (job.valid && job.ready) || (reject.valid && reject.ready);
  assign out_free    = !out_valid || out_take;
  assign out_load    = flags_valid && out_free;
  assign flags_free  = !flags_valid || out_free;
  assign flags_load  = decode_valid && flags_free;
  assign desc_ready  = !decode_valid || flags_free;
  assign decode_load = desc_valid && desc_ready;
  assign desc_retire = out_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
      flags_valid  <= 1'b0;
      out_valid    <= 1'b0;
    end else begin
      if (decode_load) decode_valid <= 1'b1;
      else if (flags_load) decode_valid <= 1'b0;
      if (flags_load) flags_valid <= 1'b1;
      else if (out_load) flags_valid <= 1'b0;
      if (out_load) out_valid <= 1'b1;
      else if (out_take) out_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  desc_t                decode_desc;
  logic                 decode_reserved;
  logic  [        31:0] decode_seq;
  logic  [JobSlotW-1:0] decode_slot;
  logic  [        15:0] decode_ring_index;
  logic                 decode_read_error;
  logic  [         7:0] decode_read_detail;

  always_ff @(posedge clk) begin
    if (decode_load) begin
      decode_desc <= decode(desc_bytes);
      decode_reserved <= (|desc_bytes[DescBytes*8-1:ReservedLsb]) || (|(field32(
          desc_bytes, DescOffFormat
      ) & ~DescFormatUsedBits));
      decode_seq <= desc_seq;
      decode_slot <= desc_slot;
      decode_ring_index <= desc_ring_index;
      decode_read_error <= desc_read_error;
      decode_read_detail <= desc_read_detail;
    end
  end

  // ---------------------------------------------------------------------------
  // FIELD CHECKS
  // ---------------------------------------------------------------------------
  // Bit n-1 of fail is the check with detail code n. OutSize is finished in the
  // next stage from the product started here.
  logic [ChecksW-1:0] fail;
  logic               attention;
  logic [        8:0] footprint;
  logic [        7:0] align_mask;
  logic [        7:0] table_low;
  logic [        7:0] rows;
  logic [       15:0] heads_rows;
  logic [        3:0] head_index;
  logic [        4:0] pass_heads;

  assign attention = decode_desc.mode == ModeAttention;
  assign footprint = row_footprint(decode_desc.kv_fmt, decode_desc.head_dim);
  assign align_mask = 8'(footprint - 9'd1);
  assign table_low = decode_desc.table_base[7:0] | decode_desc.chunk_stride[7:0] |
      decode_desc.head_stride[7:0] | decode_desc.row_stride[7:0] | decode_desc.value_offset[7:0];
  assign rows = attention ? decode_desc.query_count : 8'd1;
  assign heads_rows = decode_desc.head_count * rows;

  // A head count of 0 or above 16 wraps in the table index. This is harmless
  // because check 3 fails first for such counts.
  assign head_index = 4'(decode_desc.head_count - 8'd1);
  assign pass_heads = pass_heads_of(decode_desc.group_size_m1, decode_desc.query_count);

  always_comb begin
    fail = '0;
    fail[DetailReserved-1] = decode_reserved;
    fail[DetailQueryCount-1] = decode_desc.query_count == '0 ||
        decode_desc.query_count > 8'(MaxQueries);
    fail[DetailHeadCount-1] = decode_desc.head_count == '0 || decode_desc.head_count > 8'(MaxHeads);
    fail[DetailHeadDim-1] = !(decode_desc.head_dim inside {8'd32, 8'd64, 8'd96, 8'd128}) ||
        ({1'b0, decode_desc.head_dim} > 9'(DimLanes));
    fail[DetailNbrCount-1] = decode_desc.nbr_count == '0 ||
        decode_desc.nbr_count > 8'(MaxNeighbors);
    fail[DetailChunkLen-1] = decode_desc.chunk_len == '0 ||
        {1'b0, decode_desc.chunk_len} > 10'(MaxChunkLen);
    fail[DetailKvFormat-1] = decode_desc.kv_fmt > KvInt8;
    fail[DetailScoreScale-1] = attention &&
        (decode_desc.score_scale[30:0] == '0 || !fp32_is_finite(decode_desc.score_scale));
    fail[DetailQueryAlign-1] = attention && decode_desc.query_base[5:0] != '0;
    fail[DetailNbrAlign-1] = decode_desc.nbr_base[5:0] != '0;
    fail[DetailTableAlign-1] = (table_low & align_mask) != '0 || decode_desc.row_stride == '0;
    fail[DetailScaleAlign-1] = decode_desc.kv_fmt == KvInt8 &&
        (decode_desc.kscale_offset[5:0] | decode_desc.vscale_offset[5:0]) != '0;
    fail[DetailOutAlign-1] = decode_desc.out_base[5:0] != '0;
    fail[DetailGroupSize-1] = !GroupDivisors[head_index][decode_desc.group_size_m1];
    fail[DetailGroupPooled-1] = !attention && decode_desc.group_size_m1 != '0;
  end

  desc_t                flags_desc;
  logic  [ ChecksW-1:0] flags_fail;
  logic  [        15:0] flags_heads_rows;
  logic  [         4:0] flags_pass_heads;
  logic  [        31:0] flags_seq;
  logic  [JobSlotW-1:0] flags_slot;
  logic  [        15:0] flags_ring_index;
  logic                 flags_read_error;
  logic  [         7:0] flags_read_detail;

  always_ff @(posedge clk) begin
    if (flags_load) begin
      flags_desc        <= decode_desc;
      flags_fail        <= fail;
      flags_heads_rows  <= heads_rows;
      flags_pass_heads  <= pass_heads;
      flags_seq         <= decode_seq;
      flags_slot        <= decode_slot;
      flags_ring_index  <= decode_ring_index;
      flags_read_error  <= decode_read_error;
      flags_read_detail <= decode_read_detail;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUT SIZE AND FIRST FAILURE
  // ---------------------------------------------------------------------------
  logic [       23:0] elements;
  logic [       25:0] needed_bytes;
  logic [ChecksW-1:0] all_fail;
  logic [        7:0] first_detail;
  desc_t              shaped_desc;

  assign elements = flags_heads_rows * flags_desc.head_dim;
  assign needed_bytes = (flags_desc.out_fmt == OutFp32) ? {elements, 2'b0} : {1'b0, elements, 1'b0};

  always_comb begin
    all_fail = flags_fail;
    all_fail[DetailOutSize-1] = flags_desc.out_size < 64'(needed_bytes);
    first_detail = DetailNone;
    for (int c = ChecksW - 1; c >= 0; c--) begin
      if (all_fail[c]) first_detail = 8'(c + 1);
    end
  end

  // pass shape, used only by jobs that pass
  assign shaped_desc = fill_pass_shape(flags_desc, flags_pass_heads);

  desc_t                  out_desc;
  logic    [        31:0] out_seq;
  logic    [JobSlotW-1:0] out_slot;
  logic    [        15:0] out_ring_index;
  status_e                out_status;
  logic    [         7:0] out_detail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_pass <= 1'b0;
    end else if (out_load) begin
      out_pass <= !flags_read_error && (all_fail == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_desc       <= shaped_desc;
      out_seq        <= flags_seq;
      out_slot       <= flags_slot;
      out_ring_index <= flags_ring_index;
      out_status     <= flags_read_error ? StatusDescReadError : StatusDescInvalid;
      out_detail     <= flags_read_error ? flags_read_detail : first_detail;
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign job.valid      = out_valid && out_pass;
  assign job.desc       = out_desc;
  assign job.seq        = out_seq;
  assign job.slot       = out_slot;
  assign job.ring_index = out_ring_index;

  // A descriptor whose read failed has no trustworthy tag.
  assign reject.valid   = out_valid && !out_pass;
  assign reject.slot    = out_slot;
  always_comb begin
    reject.result            = '0;
    reject.result.seq        = out_seq;
    reject.result.ring_index = out_ring_index;
    reject.result.tag        = (out_status == StatusDescReadError) ? '0 : out_desc.tag;
    reject.result.status     = out_status;
    reject.result.detail     = out_detail;
  end

endmodule
