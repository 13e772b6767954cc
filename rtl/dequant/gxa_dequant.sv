// Converts the key or value rows of one read port to BF16 and writes them into the tile buffer.
module gxa_dequant
  import gxa_pkg::*;
#(
    parameter bit IsValue = 1'b0,
    localparam int unsigned EntryW = $clog2(ScaleEntries)
) (
    input logic clk,
    input logic rst_n,

    // JOB BROADCAST
    input  desc_t                job_desc,
    input  logic  [JobSlotW-1:0] job_slot,
    input  logic                 job_start,
    input  logic                 flush,
    output logic                 idle,

    gxa_rd_beat_if.client  beat_in,
    gxa_tile_wr_if.dequant tile_wr,

    // SCALE ENTRY RELEASE TO THE GATHER
    output logic              scale_release_valid,
    output logic [EntryW-1:0] scale_release_entry
);

  localparam rd_client_e RowClient = IsValue ? ClientValue : ClientKey;
  localparam rd_client_e ScaleClient = IsValue ? ClientVscale : ClientKscale;
  localparam int unsigned ByteLanes = BeatBytes;  // FP8 or INT8 elements a beat
  localparam int unsigned HalfLanes = BeatBytes / 2;  // BF16 elements a beat
  localparam int unsigned Segments = DimLanes / HalfLanes;
  localparam int unsigned SegmentW = (Segments > 1) ? $clog2(Segments) : 1;

  // ---------------------------------------------------------------------------
  // ELEMENT CONVERSION
  // ---------------------------------------------------------------------------
  // NaN codes become a quiet NaN of the same sign, and subnormal codes a zero
  // of the same sign. Every other code is exact.
  function automatic bf16_t e4m3_to_bf16(logic [7:0] code);
    logic sign;
    logic [3:0] exponent;
    logic [2:0] mantissa;
    sign = code[7];
    exponent = code[6:3];
    mantissa = code[2:0];
    if (code[6:0] == 7'h7f) return {sign, 8'hff, 7'h40};
    if (exponent == '0) return {sign, 15'b0};
    return {sign, 8'(exponent) + 8'd120, mantissa, 4'b0};
  endfunction

  function automatic bf16_t e5m2_to_bf16(logic [7:0] code);
    logic sign;
    logic [4:0] exponent;
    logic [1:0] mantissa;
    sign = code[7];
    exponent = code[6:2];
    mantissa = code[1:0];
    if (exponent == 5'h1f) return (mantissa == '0) ? {sign, 8'hff, 7'h00} : {sign, 8'hff, 7'h40};
    if (exponent == '0) return {sign, 15'b0};
    return {sign, 8'(exponent) + 8'd112, mantissa, 5'b0};
  endfunction

  function automatic bf16_t int8_to_bf16(logic [7:0] code);
    logic [7:0] magnitude;
    logic [2:0] top;
    logic [6:0] aligned;  // below the leading one
    magnitude = code[7] ? 8'(-code) : code;
    if (magnitude == '0) return '0;
    top = '0;
    for (int bit_index = 1; bit_index < 8; bit_index++) begin
      if (magnitude[bit_index]) top = 3'(bit_index);
    end
    aligned = 7'(magnitude << (3'd7 - top));
    return {code[7], 8'd127 + 8'(top), aligned};
  endfunction

  function automatic logic byte_nonfinite(kv_fmt_e fmt, logic [6:0] code);
    case (fmt)
      KvFp8E4m3: return code == 7'h7f;
      KvFp8E5m2: return code[6:2] == 5'h1f;
      default:   return 1'b0;
    endcase
  endfunction

  function automatic bf16_t byte_to_bf16(kv_fmt_e fmt, logic [7:0] code);
    case (fmt)
      KvFp8E4m3: return e4m3_to_bf16(code);
      KvFp8E5m2: return e5m2_to_bf16(code);
      default:   return int8_to_bf16(code);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // JOB SETTINGS
  // ---------------------------------------------------------------------------
  kv_fmt_e       cfg_fmt;
  logic    [2:0] cfg_row_beats;
  logic    [7:0] cfg_head_dim;
  logic    [8:0] cfg_chunk_len;
  logic    [7:0] cfg_last_row;  // chunk row chunk_len - 1
  logic          cfg_nan_propagate;
  logic          cfg_bytes;  // one byte an element
  logic          flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_fmt <= KvBf16;
      cfg_row_beats <= 3'd1;
      cfg_head_dim <= '0;
      cfg_chunk_len <= '0;
      cfg_last_row <= '0;
      cfg_nan_propagate <= 1'b0;
      cfg_bytes <= 1'b0;
    end else if (job_start) begin
      cfg_fmt <= job_desc.kv_fmt;
      cfg_row_beats <= row_beats(job_desc.kv_fmt, job_desc.head_dim);
      cfg_head_dim <= job_desc.head_dim;
      cfg_chunk_len <= job_desc.chunk_len;
      cfg_last_row <= 8'(job_desc.chunk_len - 9'd1);
      cfg_nan_propagate <= job_desc.nan_propagate;
      cfg_bytes <= job_desc.kv_fmt != KvBf16;
    end
  end

  // Beats are dropped from reset or a flush until the next job starts.
  always_ff @(posedge clk) begin
    if (!rst_n) flushed <= 1'b1;
    else if (job_start) flushed <= 1'b0;
    else if (flush) flushed <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // BEAT INTAKE
  // ---------------------------------------------------------------------------
  rd_beat_t       beat;
  logic           take;
  logic           live;
  logic           take_row;
  logic           take_scale;
  logic     [1:0] row_offset;  // row of the beat within its burst
  logic     [1:0] beat_in_row;
  logic     [7:0] chunk_row;
  logic     [5:0] token;
  logic           a_valid;
  logic           a_move;
  logic           b_valid;
  logic           b_move;

  assign beat = beat_in.beat;
  assign beat_in.ready = !a_valid || a_move;
  assign take = beat_in.valid && beat_in.ready;
  assign live = !flushed && beat.tag.slot == job_slot;
  assign take_row = take && live && beat.tag.client == RowClient;
  assign take_scale = take && live && beat.tag.client == ScaleClient;

  // row and beat within the row, by beats a row
  always_comb begin
    case (cfg_row_beats)
      3'd2: {row_offset, beat_in_row} = {1'b0, beat.beat[1], 1'b0, beat.beat[0]};
      3'd3: {row_offset, beat_in_row} = (beat.beat == 2'd3) ? 4'b0100 : {2'b00, beat.beat};
      3'd4: {row_offset, beat_in_row} = {2'b00, beat.beat};
      default: {row_offset, beat_in_row} = {beat.beat, 2'b00};
    endcase
  end

  assign chunk_row = beat.tag.info[InfoRowChunkRow+:8] + 8'(row_offset);
  assign token = beat.tag.info[InfoRowToken+:6] + 6'(row_offset);

  // ---------------------------------------------------------------------------
  // SCALE BUFFER
  // ---------------------------------------------------------------------------
  fp32_t                    scale_rd_value;
  logic  [ScaleEntries-1:0] entry_bad;

  gxa_scale_buf u_scale_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en    (take_scale),
      .wr_entry (beat.tag.info[InfoScaleEntry+:EntryW]),
      .wr_beat  (beat.tag.info[InfoScaleBeat+:4] + 4'(beat.beat)),
      .wr_data  (beat.data),
      .wr_error (beat.resp[1] || beat.poison),
      .chunk_len(cfg_chunk_len),
      .rd_en    (take_row && beat_in_row == '0 && cfg_fmt == KvInt8),
      .rd_entry (beat.tag.info[InfoRowScale+:EntryW]),
      .rd_row   (chunk_row),
      .rd_scale (scale_rd_value),
      .entry_bad(entry_bad)
  );

  // ---------------------------------------------------------------------------
  // STAGE A, REGISTERED BEAT
  // ---------------------------------------------------------------------------
  logic  [AxiDataW-1:0] a_data;
  logic                 a_error;
  logic                 a_buf;
  logic  [  TokenW-1:0] a_token;
  logic  [         4:0] a_nbr;
  logic  [  EntryW-1:0] a_entry;
  logic  [         7:0] a_chunk_row;
  logic  [         1:0] a_beat_in_row;
  logic                 a_first;
  logic                 a_last;
  logic                 a_fresh;  // first cycle in stage A, scale read data valid
  fp32_t                a_scale_held;
  fp32_t                a_scale;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      a_valid <= 1'b0;
      a_fresh <= 1'b0;
    end else begin
      if (take) a_valid <= take_row;
      else if (a_move) a_valid <= 1'b0;
      a_fresh <= take_row;
    end
  end

  always_ff @(posedge clk) begin
    if (take_row) begin
      a_data <= beat.data;
      a_error <= beat.resp[1] || beat.poison;
      a_buf <= beat.tag.info[InfoRowBuf];
      a_token <= TokenW'(token);
      a_nbr <= beat.tag.info[InfoRowNbr+:5];
      a_entry <= beat.tag.info[InfoRowScale+:EntryW];
      a_chunk_row <= chunk_row;
      a_beat_in_row <= beat_in_row;
      a_first <= beat_in_row == '0;
      a_last <= 3'(beat_in_row) == cfg_row_beats - 3'd1;
    end
    if (a_fresh) a_scale_held <= scale_rd_value;
  end

  assign a_scale = a_fresh ? scale_rd_value : a_scale_held;
  assign a_move  = !b_valid || b_move;

  // ---------------------------------------------------------------------------
  // CONVERSION
  // ---------------------------------------------------------------------------
  logic [          7:0] lanes_left;  // elements of the row from this beat on
  logic [ByteLanes-1:0] lane_used;
  logic [ AxiDataW-1:0] conv_lower;
  logic [ AxiDataW-1:0] conv_upper;
  logic                 conv_upper_write;
  logic                 conv_nonfinite;
  logic [ SegmentW-1:0] conv_segment;

  assign lanes_left = cfg_bytes ? cfg_head_dim - {a_beat_in_row, 6'b0} :
      cfg_head_dim - {1'b0, a_beat_in_row, 5'b0};

  always_comb begin
    for (int lane = 0; lane < ByteLanes; lane++) lane_used[lane] = 8'(lane) < lanes_left;
  end

  logic [ByteLanes-1:0][15:0] byte_value;
  logic [ByteLanes-1:0] byte_bad;
  logic [HalfLanes-1:0] half_bad;

  always_comb begin
    for (int lane = 0; lane < ByteLanes; lane++) begin
      byte_value[lane] = byte_to_bf16(cfg_fmt, a_data[lane*8+:8]);
      byte_bad[lane]   = lane_used[lane] && byte_nonfinite(cfg_fmt, a_data[lane*8+:7]);
    end
    for (int lane = 0; lane < HalfLanes; lane++) begin
      half_bad[lane] = lane_used[lane] && !bf16_is_finite(a_data[lane*16+:16]);
    end
  end

  assign conv_lower = cfg_bytes ? byte_value[HalfLanes-1:0] : a_data;
  assign conv_upper = byte_value[ByteLanes-1:HalfLanes];
  assign conv_nonfinite = cfg_bytes ? |byte_bad : |half_bad;
  assign conv_upper_write = cfg_bytes && lanes_left > 8'(HalfLanes);
  assign conv_segment = SegmentW'(cfg_bytes ? {a_beat_in_row, 1'b0} : {1'b0, a_beat_in_row});

  // ---------------------------------------------------------------------------
  // STAGE B, TILE WRITE
  // ---------------------------------------------------------------------------
  logic  [AxiDataW-1:0] b_lower;
  logic  [AxiDataW-1:0] b_upper;
  logic                 b_upper_write;
  logic  [SegmentW-1:0] b_segment;
  logic                 b_buf;
  logic  [  TokenW-1:0] b_token;
  logic  [         4:0] b_nbr;
  logic  [  EntryW-1:0] b_entry;
  logic  [         7:0] b_chunk_row;
  logic                 b_last;
  logic                 b_error;  // so far in the row
  logic                 b_nonfinite;  // so far in the row
  fp32_t                b_scale;
  logic                 row_nbr_bad;
  logic                 row_mask;
  logic                 row_passed_nonfinite;
  logic                 row_done;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      b_valid <= 1'b0;
    end else begin
      if (a_move) b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid && a_move) begin
      b_lower <= conv_lower;
      b_upper <= conv_upper;
      b_upper_write <= conv_upper_write;
      b_segment <= conv_segment;
      b_buf <= a_buf;
      b_token <= a_token;
      b_nbr <= a_nbr;
      b_entry <= a_entry;
      b_chunk_row <= a_chunk_row;
      b_last <= a_last;
      b_error <= a_first ? a_error : b_error || a_error;
      b_nonfinite <= a_first ? conv_nonfinite : b_nonfinite || conv_nonfinite;
      if (a_first) b_scale <= a_scale;
    end
  end

  assign row_nbr_bad = cfg_fmt == KvInt8 && entry_bad[b_entry];
  assign row_mask = b_error || row_nbr_bad || (b_nonfinite && !cfg_nan_propagate);
  assign row_passed_nonfinite = b_nonfinite && !row_mask;

  assign tile_wr.valid = b_valid;
  assign tile_wr.buf_sel = b_buf;
  assign tile_wr.token = b_token;
  assign tile_wr.segment = b_segment;
  assign tile_wr.data_write = 1'b1;
  assign tile_wr.data = b_lower;
  assign tile_wr.upper_write = b_upper_write;
  assign tile_wr.upper_data = b_upper;
  assign tile_wr.side_write = b_last;
  assign tile_wr.side_mask = row_mask;
  assign tile_wr.side_nbr_masked = row_nbr_bad;
  assign tile_wr.side_nonfinite = row_passed_nonfinite;
  assign tile_wr.side_nbr = NeighborW'(b_nbr);
  assign tile_wr.side_scale = (cfg_fmt == KvInt8) ? b_scale : Fp32One;

  assign b_move = tile_wr.ready;
  assign row_done = b_valid && b_move && b_last;

  // ---------------------------------------------------------------------------
  // SCALE RELEASE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scale_release_valid <= 1'b0;
    end else begin
      scale_release_valid <= row_done && cfg_fmt == KvInt8 && b_chunk_row == cfg_last_row;
    end
  end

  always_ff @(posedge clk) begin
    if (row_done) scale_release_entry <= b_entry;
  end

  assign idle = !a_valid && !b_valid;

  // descriptor fields of other units, and tag bits that a reduced build drops
  logic unused_bits;
  assign unused_bits = ^{job_desc, b_nbr, token, beat.last, beat.resp[0], beat.tag.info[9:8]};

endmodule
