// Row and scale beats of every format through both dequant instances, checked against a reference conversion.
module dequant_agent
  import gxa_pkg::*;
#(
    parameter bit IsValue = 1'b0
) (
    input logic clk,
    input logic rst_n
);

  localparam rd_client_e RowClient = IsValue ? ClientValue : ClientKey;
  localparam rd_client_e ScaleClient = IsValue ? ClientVscale : ClientKscale;
  localparam int unsigned EntryW = $clog2(ScaleEntries);
  localparam int unsigned Segments = DimLanes / 32;

  desc_t job_desc;
  logic [JobSlotW-1:0] job_slot;
  logic job_start;
  logic flush;
  logic idle;
  logic scale_release_valid;
  logic [EntryW-1:0] scale_release_entry;

  gxa_rd_beat_if beat_if ();
  gxa_tile_wr_if tile_if ();

  gxa_dequant #(
      .IsValue(IsValue)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           (job_desc),
      .job_slot           (job_slot),
      .job_start          (job_start),
      .flush              (flush),
      .idle               (idle),
      .beat_in            (beat_if),
      .tile_wr            (tile_if),
      .scale_release_valid(scale_release_valid),
      .scale_release_entry(scale_release_entry)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE CONVERSION
  // ---------------------------------------------------------------------------
  // Decodes a code to its real value and encodes that value as BF16 from the
  // bits of the double, which must be exact.
  function automatic logic [15:0] real_to_bf16(bit sign, real magnitude);
    logic [63:0] bits;
    int exponent;
    if (magnitude == 0.0) return {sign, 15'h0};
    bits = $realtobits(magnitude);
    exponent = int'(bits[62:52]) - 1023 + 127;
    if (bits[44:0] != '0 || exponent < 1 || exponent > 254) begin
      $error("value %g is not a normal BF16", magnitude);
    end
    return {sign, 8'(exponent), bits[51:45]};
  endfunction

  function automatic logic [15:0] ref_convert(kv_fmt_e fmt, logic [7:0] code, output bit bad);
    bit sign;
    int exponent;
    int mantissa;
    sign = code[7];
    bad  = 1'b0;
    case (fmt)
      KvFp8E4m3: begin
        exponent = code[6:3];
        mantissa = code[2:0];
        if (exponent == 15 && mantissa == 7) begin
          bad = 1'b1;
          return {sign, 8'hff, 7'h40};
        end
        if (exponent == 0) return {sign, 15'h0};  // subnormal, flushed
        return real_to_bf16(sign, (1.0 + mantissa / 8.0) * 2.0 ** (exponent - 7));
      end
      KvFp8E5m2: begin
        exponent = code[6:2];
        mantissa = code[1:0];
        if (exponent == 31) begin
          bad = 1'b1;
          return (mantissa == 0) ? {sign, 15'h7f80} : {sign, 8'hff, 7'h40};
        end
        if (exponent == 0) return {sign, 15'h0};  // subnormal, flushed
        return real_to_bf16(sign, (1.0 + mantissa / 4.0) * 2.0 ** (exponent - 15));
      end
      default: begin
        int value;
        value = $signed(code);
        return real_to_bf16(value < 0, (value < 0) ? -value : value);
      end
    endcase
  endfunction

  function automatic bit same_bf16(logic [15:0] seen, logic [15:0] expected);
    // any NaN of the right sign stands for a NaN
    if (expected[14:7] == 8'hff && expected[6:0] != '0) begin
      return seen[15] == expected[15] && seen[14:7] == 8'hff && seen[6:0] != '0;
    end
    return seen === expected;
  endfunction

  // ---------------------------------------------------------------------------
  // EXPECTED ROWS
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                         buf_sel;
    int unsigned                token;
    int unsigned                nbr;
    logic [Segments-1:0]        segs;        // segments to be written
    logic [Segments-1:0][511:0] data;
    logic                       mask;
    logic                       nbr_masked;
    logic                       nonfinite;
    fp32_t                      scale;
  } row_t;

  // a release is due once the neighbor's last row is written
  typedef struct {
    int unsigned entry;
    int unsigned rows_needed;
  } release_t;

  row_t                              expected_rows                              [           $];
  release_t                          expected_releases                          [           $];
  int unsigned                       rows_pushed;
  bit                                entry_busy                                 [ScaleEntries];
  int unsigned                       errors;
  int unsigned                       rows_checked;
  int unsigned                       masked_rows;
  int unsigned                       passed_nonfinite;
  int unsigned                       releases_seen;
  bit                                sink_hold;  // tile ready held low
  bit                                sink_full_rate;  // tile ready held high
  logic        [Segments-1:0]        got_segs;
  logic        [Segments-1:0][511:0] got_data;

  // TILE WRITE SINK
  always @(negedge clk) begin
    tile_if.ready <= !sink_hold && (sink_full_rate || $urandom_range(0, 9) < 7);
  end

  always @(posedge clk) begin
    if (rst_n && tile_if.valid && tile_if.ready) begin
      row_t row;
      if (expected_rows.size() == 0) begin
        $error("tile write with no row expected: buf %0d token %0d", tile_if.buf_sel,
               tile_if.token);
        errors++;
      end else begin
        row = expected_rows[0];
        if (tile_if.buf_sel !== row.buf_sel || tile_if.token !== TokenW'(row.token)) begin
          $error("tile write to buf %0d token %0d, expected buf %0d token %0d", tile_if.buf_sel,
                 tile_if.token, row.buf_sel, row.token);
          errors++;
        end
        if (tile_if.data_write) begin
          got_segs[tile_if.segment] = 1'b1;
          got_data[tile_if.segment] = tile_if.data;
        end
        if (tile_if.upper_write) begin
          got_segs[tile_if.segment+1] = 1'b1;
          got_data[tile_if.segment+1] = tile_if.upper_data;
        end
        if (tile_if.side_write) begin
          check_row(row, tile_if.side_mask, tile_if.side_nbr_masked, tile_if.side_nonfinite,
                    tile_if.side_nbr, tile_if.side_scale);
          void'(expected_rows.pop_front());
          got_segs = '0;
        end
      end
    end
    if (rst_n && scale_release_valid) begin
      releases_seen++;
      if (expected_releases.size() == 0 || expected_releases[0].entry != scale_release_entry) begin
        $error("scale entry %0d released out of turn", scale_release_entry);
        errors++;
      end else if (rows_checked < expected_releases[0].rows_needed) begin
        $error("scale entry %0d released before the neighbor's last row", scale_release_entry);
        errors++;
        void'(expected_releases.pop_front());
      end else begin
        void'(expected_releases.pop_front());
      end
      entry_busy[scale_release_entry] = 1'b0;
    end
  end

  task automatic check_row(row_t row, logic mask, logic nbr_masked, logic nonfinite,
                           logic [NeighborW-1:0] nbr, fp32_t scale);
    rows_checked++;
    if (row.mask) masked_rows++;
    if (row.nonfinite) passed_nonfinite++;
    if ({mask, nbr_masked, nonfinite} !== {row.mask, row.nbr_masked, row.nonfinite}) begin
      $error("token %0d: mask, neighbor mask, non-finite %b%b%b, expected %b%b%b", row.token, mask,
             nbr_masked, nonfinite, row.mask, row.nbr_masked, row.nonfinite);
      errors++;
    end
    if (nbr !== NeighborW'(row.nbr) || scale !== row.scale) begin
      $error("token %0d: neighbor %0d scale %h, expected %0d %h", row.token, nbr, scale, row.nbr,
             row.scale);
      errors++;
    end
    if (got_segs !== row.segs) begin
      $error("token %0d: segments %b written, expected %b", row.token, got_segs, row.segs);
      errors++;
    end
    for (int s = 0; s < Segments; s++) begin
      if (!row.segs[s]) continue;
      for (int e = 0; e < 32; e++) begin
        if (!same_bf16(got_data[s][e*16+:16], row.data[s][e*16+:16])) begin
          $error("token %0d element %0d: %h, expected %h", row.token, s * 32 + e,
                 got_data[s][e*16+:16], row.data[s][e*16+:16]);
          errors++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // BEAT DRIVER
  // ---------------------------------------------------------------------------
  int unsigned cycle_count;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  int unsigned beats_sent;
  int unsigned stall_cycles;  // valid beat not taken
  bit          gaps;  // random idle cycles between beats

  task automatic idle_drivers();
    beat_if.valid = 1'b0;
    beat_if.beat = '0;
    job_desc = '0;
    job_slot = '0;
    job_start = 1'b0;
    flush = 1'b0;
    sink_hold = 1'b0;
    sink_full_rate = 1'b0;
    gaps = 1'b1;
  endtask

  // Drivers change inputs at the falling edge. Without gaps the valid stays
  // high from one beat to the next, bursts included.
  task automatic bus_idle();
    @(negedge clk);
    beat_if.valid = 1'b0;
  endtask

  task automatic send_burst(rd_beat_t beats[$]);
    foreach (beats[k]) begin
      if (gaps) begin
        @(negedge clk);
        beat_if.valid = 1'b0;
        while ($urandom_range(0, 4) == 0) @(negedge clk);
      end
      beat_if.valid = 1'b1;
      beat_if.beat  = beats[k];
      @(posedge clk);
      while (!beat_if.ready) begin
        stall_cycles++;
        @(posedge clk);
      end
      beats_sent++;
      @(negedge clk);
      beat_if.valid = 1'b0;
    end
  endtask

  task automatic start_job(kv_fmt_e fmt, int unsigned head_dim, int unsigned chunk_len,
                           bit nan_propagate, logic [JobSlotW-1:0] slot);
    @(negedge clk);
    job_desc = '0;
    job_desc.kv_fmt = fmt;
    job_desc.head_dim = 8'(head_dim);
    job_desc.chunk_len = 9'(chunk_len);
    job_desc.nan_propagate = nan_propagate;
    job_desc.query_count = 8'd8;
    job_desc.head_count = 8'd1;
    job_slot = slot;
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // element kinds of a row
  typedef enum int {
    RowPlain,
    RowNan,
    RowInf,
    RowSweep
  } row_kind_e;

  int unsigned sweep_code;  // next code of a sweep row

  function automatic logic [7:0] plain_byte(kv_fmt_e fmt);
    logic [7:0] code;
    do code = 8'($urandom); while (fmt != KvInt8 && byte_special(fmt, code));
    return code;
  endfunction

  function automatic bit byte_special(kv_fmt_e fmt, logic [7:0] code);
    if (fmt == KvFp8E4m3) return code[6:0] == 7'h7f;
    if (fmt == KvFp8E5m2) return code[6:2] == 5'h1f;
    return 1'b0;
  endfunction

  function automatic logic [15:0] plain_bf16();
    logic [15:0] value;
    value = 16'($urandom);
    if (value[14:7] == 8'hff) value[14] = 1'b0;
    return value;
  endfunction

  // One job's worth of neighbors: scale vector, then rows in bursts.
  // error_mode 0: random errors on 3% of beats; 1: one error a burst on its
  // first, middle or last beat in turn; 2: none.
  int unsigned token_pos;
  int unsigned directed_turn;

  task automatic send_neighbor(kv_fmt_e fmt, int unsigned head_dim, int unsigned chunk_len,
                               bit nan_propagate, logic [JobSlotW-1:0] slot, int unsigned nbr,
                               int unsigned entry, int unsigned error_mode, int unsigned bad_scale,
                               int unsigned row_mix);
    fp32_t scales[];
    bit nbr_bad;
    int unsigned row_beats;
    int unsigned row_bytes;
    int unsigned max_rows;
    int unsigned row;

    row_bytes = (fmt == KvBf16) ? head_dim * 2 : head_dim;
    row_beats = (row_bytes + 63) / 64;
    max_rows  = 4 / row_beats;
    nbr_bad   = 1'b0;

    // SCALE VECTOR
    if (fmt == KvInt8) begin
      int unsigned vector_beats;
      int unsigned bad_lane;
      int unsigned bad_beat;
      int unsigned beat_index;
      vector_beats = (chunk_len + 15) / 16;
      scales = new[vector_beats * 16];
      foreach (scales[k]) begin
        scales[k] = {1'($urandom), 8'($urandom_range(100, 150)), 23'($urandom)};
        // junk past the chunk length must not mask the neighbor
        if (k >= chunk_len) scales[k] = ($urandom_range(0, 1) == 0) ? 32'h0 : 32'h7fc0_0000;
      end
      bad_lane = $urandom_range(0, chunk_len - 1);
      bad_beat = $urandom_range(0, vector_beats - 1);
      case (bad_scale)
        1: scales[bad_lane] = 32'h0000_0000;
        2: scales[bad_lane] = 32'h8000_0000;
        3: scales[bad_lane] = {1'($urandom), 31'h7f80_0000};
        4: scales[bad_lane] = 32'h7fc0_0001;
        default: ;
      endcase
      nbr_bad = bad_scale inside {[1 : 6]};

      // the gather reuses an entry only after its release
      while (entry_busy[entry]) bus_idle();
      entry_busy[entry] = 1'b1;
      beat_index = 0;
      while (beat_index < vector_beats) begin
        rd_beat_t beats[$];
        int unsigned burst;
        burst = $urandom_range(1, 4);
        if (burst > vector_beats - beat_index) burst = vector_beats - beat_index;
        for (int k = 0; k < burst; k++) begin
          rd_beat_t beat;
          beat = '0;
          beat.tag.slot = slot;
          beat.tag.client = ScaleClient;
          beat.tag.info[InfoScaleEntry+:2] = 2'(entry);
          beat.tag.info[InfoScaleNbr+:5] = 5'(nbr);
          beat.tag.info[InfoScaleBeat+:4] = 4'(beat_index);
          beat.beat = 2'(k);
          beat.last = k == burst - 1;
          for (int lane = 0; lane < 16; lane++)
          beat.data[lane*32+:32] = scales[(beat_index+k)*16+lane];
          if (bad_scale == 5 && beat_index + k == bad_beat) beat.resp = RespSlverr;
          if (bad_scale == 6 && beat_index + k == bad_beat) beat.poison = 1'b1;
          beats.push_back(beat);
        end
        send_burst(beats);
        beat_index += burst;
      end
    end

    // ROWS
    row = 0;
    while (row < chunk_len) begin
      rd_beat_t beats[$];
      int unsigned rows;
      int unsigned error_beat;
      rows = $urandom_range(1, max_rows);
      if (rows > chunk_len - row) rows = chunk_len - row;
      if (rows > 64 - token_pos % 64) rows = 64 - token_pos % 64;
      error_beat = 99;
      if (error_mode == 1) begin
        case (directed_turn % 4)
          1: error_beat = 0;
          2: error_beat = (rows * row_beats) / 2;
          3: error_beat = rows * row_beats - 1;
          default: ;
        endcase
        directed_turn++;
      end
      for (int r = 0; r < rows; r++) begin
        row_t expected;
        logic [7:0] bytes[256];
        logic [15:0] elements[128];
        bit row_error;
        bit row_nonfinite;
        row_kind_e kind;
        int unsigned special_pos;

        kind = RowPlain;
        if (row_mix != 0 && $urandom_range(0, 9) == 0) kind = row_kind_e'($urandom_range(1, 2));
        if (row_mix == 2) kind = RowSweep;
        special_pos = $urandom_range(0, head_dim - 1);

        // ELEMENTS
        for (int e = 0; e < 128; e++) begin
          if (fmt == KvBf16) begin
            elements[e] = plain_bf16();
            if (e >= head_dim) elements[e] = 16'h7fc1;
          end else begin
            bytes[e] = plain_byte(fmt);
            if (kind == RowSweep) begin
              bytes[e] = 8'(sweep_code);
              sweep_code++;
            end
            if (e >= head_dim) bytes[e] = 8'hff;
          end
        end
        if (kind == RowNan) begin
          if (fmt == KvBf16)
            elements[special_pos] = {1'($urandom), 8'hff, 7'h01 + 7'($urandom_range(0, 126))};
          else if (fmt == KvFp8E4m3) bytes[special_pos] = {1'($urandom), 7'h7f};
          else if (fmt == KvFp8E5m2)
            bytes[special_pos] = {1'($urandom), 5'h1f, 2'($urandom_range(1, 3))};
        end
        if (kind == RowInf) begin
          if (fmt == KvBf16) elements[special_pos] = {1'($urandom), 15'h7f80};
          else if (fmt == KvFp8E5m2) bytes[special_pos] = {1'($urandom), 7'h7c};
          else if (fmt == KvFp8E4m3) bytes[special_pos] = {1'($urandom), 7'h7e};  // 448, finite
        end

        // EXPECTED
        expected.buf_sel = (token_pos / 64) % 2;
        expected.token = token_pos % 64;
        expected.nbr = nbr;
        expected.segs = '0;
        row_nonfinite = 1'b0;
        for (int e = 0; e < head_dim; e++) begin
          logic [15:0] value;
          bit bad;
          if (fmt == KvBf16) begin
            value = elements[e];
            bad   = value[14:7] == 8'hff;
          end else begin
            value = ref_convert(fmt, bytes[e], bad);
          end
          if (bad) row_nonfinite = 1'b1;
          expected.segs[e/32] = 1'b1;
          expected.data[e/32][(e%32)*16+:16] = value;
        end
        row_error = 1'b0;

        // BEATS
        for (int k = 0; k < row_beats; k++) begin
          rd_beat_t beat;
          int unsigned index;
          index = r * row_beats + k;
          beat = '0;
          beat.tag.slot = slot;
          beat.tag.client = RowClient;
          beat.tag.info[InfoRowBuf] = expected.buf_sel;
          beat.tag.info[InfoRowToken+:6] = 6'(token_pos % 64 - r);
          beat.tag.info[InfoRowNbr+:5] = 5'(nbr);
          beat.tag.info[InfoRowScale+:2] = 2'(entry);
          beat.tag.info[InfoRowChunkRow+:8] = 8'(row - 0);
          beat.beat = 2'(index);
          beat.last = index == rows * row_beats - 1;
          if (fmt == KvBf16) begin
            for (int e = 0; e < 32; e++) beat.data[e*16+:16] = elements[k*32+e];
          end else begin
            for (int e = 0; e < 64; e++) beat.data[e*8+:8] = bytes[k*64+e];
          end
          if (error_mode == 0 && $urandom_range(0, 99) < 3 || index == error_beat) begin
            case ($urandom_range(
                0, 2
            ))
              0: beat.resp = RespSlverr;
              1: beat.resp = RespDecerr;
              default: beat.poison = 1'b1;
            endcase
            row_error = 1'b1;
          end else if ($urandom_range(0, 19) == 0) begin
            beat.resp = RespExokay;
          end
          beats.push_back(beat);
        end

        expected.nbr_masked = fmt == KvInt8 && nbr_bad;
        expected.mask = row_error || expected.nbr_masked || (row_nonfinite && !nan_propagate);
        expected.nonfinite = row_nonfinite && !expected.mask;
        expected.scale = (fmt == KvInt8) ? scales[row+r] : Fp32One;
        expected_rows.push_back(expected);
        rows_pushed++;
        token_pos++;
      end

      // the tag names the burst's first row
      foreach (beats[k]) begin
        beats[k].tag.info[InfoRowToken+:6] = 6'((token_pos - rows) % 64);
        beats[k].tag.info[InfoRowChunkRow+:8] = 8'(row);
      end
      send_burst(beats);
      row += rows;
    end
    if (fmt == KvInt8) expected_releases.push_back('{entry, rows_pushed});
  endtask

  task automatic wait_drained();
    int unsigned limit;
    bus_idle();
    limit = 0;
    while ((expected_rows.size() != 0 || expected_releases.size() != 0 || !idle) && limit < 5000) begin
      @(posedge clk);
      limit++;
    end
    repeat (3) @(posedge clk);
    if (expected_rows.size() != 0 || expected_releases.size() != 0) begin
      $error("%0d rows and %0d releases still expected", expected_rows.size(),
             expected_releases.size());
      errors++;
    end
  endtask

  task automatic run_job(kv_fmt_e fmt, int unsigned head_dim, int unsigned chunk_len,
                         bit nan_propagate, int unsigned neighbors, int unsigned error_mode,
                         int unsigned row_mix, bit scale_faults);
    logic [JobSlotW-1:0] slot;
    slot = JobSlotW'($urandom);
    start_job(fmt, head_dim, chunk_len, nan_propagate, slot);
    token_pos = 0;
    for (int n = 0; n < neighbors; n++) begin
      int unsigned bad_scale;
      bad_scale = (scale_faults && fmt == KvInt8) ? n % 7 : 0;
      send_neighbor(fmt, head_dim, chunk_len, nan_propagate, slot, n, n % ScaleEntries, error_mode,
                    bad_scale, row_mix);
    end
    wait_drained();
  endtask

  // Full rate: no gaps, tile ready held high, and no beat may wait.
  task automatic run_full_rate(kv_fmt_e fmt, int unsigned head_dim, int unsigned chunk_len);
    int unsigned stalls_before;
    int unsigned beats_before;
    int unsigned start_cycle;
    int unsigned cycles;
    gaps = 1'b0;
    sink_full_rate = 1'b1;
    stalls_before = stall_cycles;
    beats_before = beats_sent;
    start_cycle = cycle_count;
    run_job(fmt, head_dim, chunk_len, 1'b0, 4, 2, 0, 1'b0);
    cycles = cycle_count - start_cycle;
    if (stall_cycles != stalls_before) begin
      $error("full rate %s d%0d: %0d stall cycles", fmt.name(), head_dim,
             stall_cycles - stalls_before);
      errors++;
    end
    $display("full rate %s d%0d: %0d beats, %0d stall cycles, %0d cycles with job start and drain",
             fmt.name(), head_dim, beats_sent - beats_before, stall_cycles - stalls_before, cycles);
    gaps = 1'b1;
    sink_full_rate = 1'b0;
  endtask

  // Flush with a row half written: nothing of it reaches the tile buffer, the
  // unit is idle a cycle later, and beats of the flushed job are dropped.
  task automatic run_flush();
    rd_beat_t beats[$];
    rd_beat_t beat;
    logic [JobSlotW-1:0] slot;
    slot = 2'd1;
    start_job(KvBf16, 128, 8, 1'b0, slot);
    token_pos = 0;
    send_neighbor(KvBf16, 128, 4, 1'b0, slot, 0, 0, 2, 0, 0);
    wait_drained();
    sink_hold = 1'b1;
    // two beats fill the stages while the tile write is held
    for (int k = 0; k < 2; k++) begin
      beat = '0;
      beat.tag.slot = slot;
      beat.tag.client = RowClient;
      beat.tag.info[InfoRowToken+:6] = 6'd4;
      beat.beat = 2'(k);
      beats.push_back(beat);
    end
    send_burst(beats);
    repeat (3) @(posedge clk);
    if (idle) begin
      $error("held row beats not in the pipeline");
      errors++;
    end
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    if (!idle) begin
      $error("not idle after flush");
      errors++;
    end
    sink_hold = 1'b0;
    beats.delete();
    beat.beat = 2'd2;
    beats.push_back(beat);
    send_burst(beats);
    repeat (10) @(posedge clk);
    for (int e = 0; e < ScaleEntries; e++) entry_busy[e] = 1'b0;

    // a beat of another slot is dropped too
    start_job(KvBf16, 64, 4, 1'b0, 2'd2);
    beats.delete();
    beat.tag.slot = 2'd3;
    beat.beat = 2'd0;
    beats.push_back(beat);
    send_burst(beats);
    token_pos = 0;
    send_neighbor(KvBf16, 64, 4, 1'b0, 2'd2, 1, 0, 2, 0, 0);
    wait_drained();
  endtask

  initial begin
    errors = 0;
    rows_checked = 0;
    rows_pushed = 0;
    masked_rows = 0;
    passed_nonfinite = 0;
    releases_seen = 0;
    beats_sent = 0;
    stall_cycles = 0;
    sweep_code = 0;
    directed_turn = 0;
    got_segs = '0;
    cycle_count = 0;
    foreach (entry_busy[e]) entry_busy[e] = 1'b0;
    idle_drivers();
  end

endmodule

module tb_dequant;
  import gxa_pkg::*;

  localparam int unsigned MaxCycles = 600000;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle;
  always #1 clk = ~clk;

  dequant_agent #(
      .IsValue(1'b0)
  ) u_key (
      .clk  (clk),
      .rst_n(rst_n)
  );
  dequant_agent #(
      .IsValue(1'b1)
  ) u_value (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == MaxCycles) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Hand-worked constants of the reference conversion itself.
  task automatic check_reference(output int unsigned failures);
    bit bad;
    failures = 0;
    if (u_key.ref_convert(KvFp8E4m3, 8'h7e, bad) !== 16'h43e0) failures++;  // 448
    if (u_key.ref_convert(KvFp8E4m3, 8'hfe, bad) !== 16'hc3e0) failures++;  // -448
    if (u_key.ref_convert(KvFp8E4m3, 8'h81, bad) !== 16'h8000) failures++;  // -2^-9, flushed
    if (u_key.ref_convert(KvFp8E5m2, 8'h7b, bad) !== 16'h4760) failures++;  // 57344
    if (u_key.ref_convert(KvFp8E5m2, 8'h01, bad) !== 16'h0000) failures++;  // 2^-16, flushed
    if (u_key.ref_convert(KvFp8E5m2, 8'hfc, bad) !== 16'hff80 || !bad) failures++;  // -Inf
    if (u_key.ref_convert(KvInt8, 8'h80, bad) !== 16'hc300) failures++;  // -128
    if (u_key.ref_convert(KvInt8, 8'h7f, bad) !== 16'h42fe) failures++;  // 127
    if (u_key.ref_convert(KvInt8, 8'h00, bad) !== 16'h0000) failures++;
  endtask

  task automatic job_list(int agent);
    kv_fmt_e formats[4] = '{KvBf16, KvFp8E4m3, KvFp8E5m2, KvInt8};
    int unsigned dims[4] = '{32, 64, 96, 128};
    for (int f = 0; f < 4; f++) begin
      for (int d = 0; d < 4; d++) begin
        for (int policy = 0; policy < 2; policy++) begin
          if (agent == 0)
            u_key.run_job(formats[f], dims[d], 1 + $urandom_range(0, 40), policy[0], 5, 0, 1, 1'b1);
          else
            u_value.run_job(formats[f], dims[d], 1 + $urandom_range(0, 40), policy[0], 5, 0, 1,
                            1'b1);
        end
      end
    end
  endtask

  int unsigned errors;
  int unsigned ref_failures;

  initial begin
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    check_reference(ref_failures);
    if (ref_failures != 0) begin
      $error("reference conversion fails %0d hand-worked constants", ref_failures);
      errors++;
    end

    // EVERY FORMAT, HEAD DIMENSION AND NAN POLICY
    fork
      job_list(0);
      job_list(1);
    join
    $display("formats done");

    // CODE SWEEPS: every FP8 and INT8 code, with and without the NaN policy
    for (int f = 1; f < 4; f++) begin
      for (int policy = 0; policy < 2; policy++) begin
        u_key.sweep_code = 0;
        u_key.run_job(kv_fmt_e'(f), 128, 8, policy[0], 1, 2, 2, 1'b0);
        u_value.sweep_code = 0;
        u_value.run_job(kv_fmt_e'(f), 64, 8, policy[0], 1, 2, 2, 1'b0);
      end
    end
    $display("sweeps done");

    // DIRECTED ERRORS: first, middle and last beat of rows and multi-row bursts
    u_key.run_job(KvBf16, 128, 24, 1'b0, 2, 1, 0, 1'b0);
    u_key.run_job(KvBf16, 32, 24, 1'b0, 2, 1, 0, 1'b0);
    u_key.run_job(KvFp8E4m3, 64, 24, 1'b0, 2, 1, 0, 1'b0);
    u_value.run_job(KvFp8E5m2, 128, 24, 1'b1, 2, 1, 1, 1'b0);
    u_value.run_job(KvInt8, 96, 24, 1'b0, 2, 1, 0, 1'b0);
    $display("directed errors done");

    // INT8 SCALES: long vectors, every bad kind, entries reused
    u_key.run_job(KvInt8, 32, 256, 1'b0, 7, 2, 0, 1'b1);
    u_value.run_job(KvInt8, 64, 200, 1'b1, 7, 0, 1, 1'b1);
    $display("scales done");

    // FULL RATE, INT8 keys at chunk length 256
    for (int f = 0; f < 4; f++) begin
      u_key.run_full_rate(kv_fmt_e'(f), 128, (f == 3) ? 256 : 64);
      u_value.run_full_rate(kv_fmt_e'(f), 32, 64);
    end

    // FLUSH
    u_key.run_flush();
    u_value.run_flush();

    errors += u_key.errors + u_value.errors;
    $display("key: %0d rows checked, %0d masked, %0d passed non-finite, %0d releases",
             u_key.rows_checked, u_key.masked_rows, u_key.passed_nonfinite, u_key.releases_seen);
    $display("value: %0d rows checked, %0d masked, %0d passed non-finite, %0d releases",
             u_value.rows_checked, u_value.masked_rows, u_value.passed_nonfinite,
             u_value.releases_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
