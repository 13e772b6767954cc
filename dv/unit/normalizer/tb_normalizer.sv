// Normalizer jobs of several shapes and both output formats, every beat's address and data checked.
module tb_normalizer;
  import gxa_pkg::*;
  import gxa_fp32_real_pkg::*;

  localparam int unsigned SegmentElems = AxiDataW / 32;
  localparam int unsigned Segments = DimLanes / SegmentElems;
  localparam int unsigned WatchdogCycles = 400000;

  `include "gxa_job_control.svh"

  logic nonfinite_result, nonfinite_input;

  gxa_drain_if drain ();
  gxa_out_if out ();

  gxa_normalizer u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_start       (job_start),
      .job_desc        (job_desc),
      .job_slot        (job_slot),
      .flush           (flush),
      .idle            (idle),
      .drain           (drain.sink),
      .out             (out.source),
      .nonfinite_result(nonfinite_result),
      .nonfinite_input (nonfinite_input)
  );

  gxa_handshake_chk #(
      .Width(AxiAddrW + AxiDataW + JobSlotW + 1)
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (out.valid),
      .ready  (out.ready || flush),  // a flush ends the beat on both sides
      .payload({out.addr, out.data, out.slot, out.job_last})
  );

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  function automatic real fp32_real(fp32_t value);
    return fp32_bits_to_real(value);
  endfunction

  function automatic bit is_nan32(fp32_t value);
    return value[30:23] == 8'hff && value[22:0] != 0;
  endfunction

  // round to BF16, nearest even, by comparing the two neighbours in real arithmetic
  function automatic bf16_t ref_bf16(fp32_t value);
    bf16_t below, above;
    real low, high, exact;
    if (is_nan32(value)) return Bf16QuietNan;
    if (value[30:23] == 8'hff || value[15:0] == 0) return value[31:16];
    below = value[31:16];
    above = below + 1'b1;
    exact = fp32_real(value);
    low = fp32_real({below, 16'h0});
    high = (above[14:7] == 8'hff) ? 2.0 * fp32_real({below, 16'h0}) : fp32_real({above, 16'h0});
    if (value[31]) begin
      if (low - exact < exact - high) return below;
      if (low - exact > exact - high) return above;
    end else begin
      if (exact - low < high - exact) return below;
      if (exact - low > high - exact) return above;
    end
    return below[0] ? above : below;
  endfunction

  typedef struct {
    logic [AxiAddrW-1:0] addr;
    logic [AxiDataW-1:0] data;
    logic                job_last;
    logic                exact;  // l = 1: data must match bit for bit
  } beat_t;

  beat_t expected[$];
  bit job_done;  // the job's last beat was taken
  fp32_t expected_values[$][];  // per beat, exact quotients for tolerance checks
  int unsigned beats_checked = 0;
  int unsigned ties_checked = 0;
  bit expect_input_flag, expect_result_flag;

  // ---------------------------------------------------------------------------
  // JOB
  // ---------------------------------------------------------------------------
  typedef struct {
    fp32_t sum;
    logic  flag_input;
    logic  flag_result;
    fp32_t acc[DimLanes];
  } row_t;

  task automatic start_job(int queries, int heads, int dim, out_fmt_e fmt, mode_e mode,
                           logic [63:0] base);
    job_desc = '0;
    job_desc.query_count = 8'(queries);
    job_desc.head_count = 8'(heads);
    job_desc.head_dim = 8'(dim);
    job_desc.out_fmt = fmt;
    job_desc.mode = mode;
    job_desc.out_base = base;
    job_desc = with_pass_shape(job_desc);
    job_slot = JobSlotW'($urandom());
    expect_input_flag = 0;
    expect_result_flag = 0;
    job_done = 0;
    pulse_job_start();
  endtask

  task automatic drive_rows(int queries, int heads, int dim, out_fmt_e fmt, mode_e mode,
                            logic [63:0] base, int unsigned seed_kind);
    int groups, out_rows;
    bit pooled;
    pooled = mode != ModeAttention;
    groups = pooled ? 1 : (queries + QueryLanes - 1) / QueryLanes;
    out_rows = pooled ? 1 : queries;

    for (int head = 0; head < heads; head++) begin
      for (int group = 0; group < groups; group++) begin
        for (int lane = 0; lane < QueryLanes; lane++) begin
          row_t row;
          int query;
          query = group * QueryLanes + lane;
          row.flag_input = 0;
          row.flag_result = 0;
          case ($urandom_range(0, 15))
            0: row.sum = 32'h0000_0000;
            1: row.sum = Fp32One;
            2: row.flag_input = 1;
            3: row.flag_result = 1;
            default: row.sum = real_to_fp32_bits(0.5 + $urandom_range(0, 100000) / 997.0);
          endcase
          if (seed_kind == 1) row.sum = Fp32One;
          for (int d = 0; d < DimLanes; d++) begin
            fp32_t value;
            value = $urandom();
            value[30:23] = 8'($urandom_range(100, 140));
            // subnormal and small accumulators, most quotients subnormal
            if (seed_kind == 3) value[30:23] = 8'($urandom_range(0, 30));
            // ties, near ties and overflow
            if (seed_kind == 1) value[15:0] = ($urandom_range(0, 1) == 1) ? 16'h8000 : 16'h7fff;
            if (seed_kind == 2 && d == 5 && lane == 1) value = 32'h7f7f_ffff;
            if (d >= dim) value = ($urandom_range(0, 1) == 1) ? Fp32QuietNan : 32'h7f80_0000;
            row.acc[d] = value;
          end
          if (seed_kind == 2 && lane == 1) row.sum = 32'h3f00_0000;
          if (query < out_rows && (!pooled || query == 0)) begin
            model_row(row, fmt, base + 64'(((head * out_rows + (pooled ? 0 : query)) * dim) *
                                            (fmt == OutBf16 ? 2 : 4)), dim,
                      head == heads - 1 && query == out_rows - 1);
          end
          for (int segment = 0; segment < Segments; segment++) begin
            drain.valid <= 1'b1;
            drain.ticket <= '0;
            drain.ticket.slot <= job_slot;
            drain.ticket.head <= HeadW'(head);
            drain.ticket.group <= GroupW'(group);
            drain.ticket.last_tile <= 1'b1;
            drain.ticket.last_group <= group == groups - 1;
            drain.ticket.last_head <= head == heads - 1;
            drain.lane <= QueryLaneW'(lane);
            drain.segment <= drain.SegmentW'(segment);
            drain.last <= lane == QueryLanes - 1 && segment == Segments - 1;
            for (int k = 0; k < SegmentElems; k++) drain.acc[k] <= row.acc[segment*SegmentElems+k];
            drain.sum <= row.sum;
            drain.qflag_input <= row.flag_input;
            drain.qflag_result <= row.flag_result;
            @(posedge clk);
            while (!drain.ready) @(posedge clk);

            // Valid drops only for a gap. Verilator 5.052 can apply a second
            // nonblocking write of one time step ahead of the first in a task.
            if ($urandom_range(0, 3) == 0) begin
              drain.valid <= 1'b0;
              repeat ($urandom_range(1, 3)) @(posedge clk);
            end
          end
        end
      end
    end
    drain.valid <= 1'b0;
  endtask

  // chain: the next job starts in the cycle after this job's last output beat
  task automatic run_job(int queries, int heads, int dim, out_fmt_e fmt, mode_e mode,
                         logic [63:0] base, int unsigned seed_kind, bit chain = 0);
    start_job(queries, heads, dim, fmt, mode, base);
    drive_rows(queries, heads, dim, fmt, mode, base, seed_kind);
    wait (job_done);
    if (nonfinite_input !== expect_input_flag || nonfinite_result !== expect_result_flag) begin
      errors++;
      $error("job flags input %b result %b, expected %b %b", nonfinite_input, nonfinite_result,
             expect_input_flag, expect_result_flag);
    end
    if (chain) begin
      chained = 1;
    end else begin
      repeat (2) @(posedge clk);
      if (!idle || expected.size() != 0) begin
        errors++;
        $error("not idle after the job's last beat");
      end
    end
  endtask

  // expected beats of one query row
  task automatic model_row(row_t row, out_fmt_e fmt, logic [63:0] addr, int dim, bit job_end);
    int elems_per_beat;
    int beats;
    elems_per_beat = (fmt == OutBf16) ? 32 : 16;
    beats = dim / elems_per_beat;
    if (row.flag_input) expect_input_flag = 1;
    if (row.flag_result) expect_result_flag = 1;
    for (int beat_index = 0; beat_index < beats; beat_index++) begin
      beat_t beat;
      fp32_t quotients[];
      quotients = new[elems_per_beat];
      beat.addr = addr + 64'(beat_index * 64);
      beat.job_last = job_end && beat_index == beats - 1;
      beat.exact = row.sum == Fp32One || row.sum[30:0] == 0 || row.flag_input || row.flag_result;
      beat.data = '0;
      for (int k = 0; k < elems_per_beat; k++) begin
        fp32_t element;
        int d;
        d = beat_index * elems_per_beat + k;
        if (row.flag_input || row.flag_result) element = Fp32QuietNan;
        else if (row.sum[30:0] == 0) element = '0;
        else if (row.sum == Fp32One) element = row.acc[d];
        else element = real_to_fp32_bits(fp32_real(row.acc[d]) / fp32_real(row.sum));
        quotients[k] = element;
        if (!row.flag_input && !row.flag_result && element[30:23] == 8'hff)
          expect_result_flag = 1;
        if (fmt == OutBf16) begin
          beat.data[k*16+:16] = ref_bf16(element);
          if (!row.flag_input && !row.flag_result && ref_bf16(element)[14:7] == 8'hff)
            expect_result_flag = 1;
        end else beat.data[k*32+:32] = element;
      end
      expected.push_back(beat);
      expected_values.push_back(quotients);
    end
  endtask

  // ---------------------------------------------------------------------------
  // OUTPUT CHECK
  // ---------------------------------------------------------------------------
  out_fmt_e check_fmt;

  function automatic bit close_enough(logic [31:0] got, logic [31:0] want, bit bf16);
    real g, w, ulp;
    int exponent;
    if (bf16) begin
      g = fp32_real({got[15:0], 16'h0});
      w = fp32_real({want[15:0], 16'h0});
      if (got[14:7] == 8'hff || want[14:7] == 8'hff) return got[15:0] == want[15:0];
      // The exponent goes through a variable because a cast inside ** stops Verilator.
      exponent = ((want[14:7] == 8'd0) ? 1 : int'(want[14:7])) - 127 - 7;
    end else begin
      g = fp32_real(got);
      w = fp32_real(want);
      if (got[30:23] == 8'hff || want[30:23] == 8'hff) return got == want;
      exponent = ((want[30:23] == 8'd0) ? 1 : int'(want[30:23])) - 127 - 23;
    end
    ulp = 2.0 ** exponent;
    return ((g - w) < 0 ? w - g : g - w) <= ulp;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out.valid && out.ready) begin
      beat_t want;
      if (expected.size() == 0) begin
        errors++;
        $error("unexpected beat at %h", out.addr);
      end else begin
        want = expected.pop_front();
        void'(expected_values.pop_front());
        beats_checked++;
        if (out.job_last) job_done = 1;
        if (out.addr !== want.addr || out.job_last !== want.job_last || out.slot !== job_slot) begin
          errors++;
          $error("beat address %h last %b, expected %h last %b", out.addr, out.job_last,
                 want.addr, want.job_last);
        end
        if (want.exact) begin
          if (out.data !== want.data) begin
            errors++;
            $error("beat at %h: data %h expected %h", out.addr, out.data, want.data);
          end
          if (check_fmt == OutBf16) ties_checked++;
        end else begin
          for (int k = 0; k < (check_fmt == OutBf16 ? 32 : 16); k++) begin
            logic [31:0] got_element, want_element;
            got_element = (check_fmt == OutBf16) ? 32'(out.data[k*16+:16]) : out.data[k*32+:32];
            want_element = (check_fmt == OutBf16) ? 32'(want.data[k*16+:16]) :
                want.data[k*32+:32];
            if (!close_enough(got_element, want_element, check_fmt == OutBf16)) begin
              errors++;
              if (errors < 20)
                $error("element %0d at %h: %h expected %h", k, out.addr, got_element,
                       want_element);
            end
          end
        end
      end
    end
  end

  always @(posedge clk) out.ready <= $urandom_range(0, 3) != 0;

  task automatic job(int queries, int heads, int dim, out_fmt_e fmt, mode_e mode,
                     logic [63:0] base, int unsigned seed_kind, bit chain = 0);
    check_fmt = fmt;
    run_job(queries, heads, dim, fmt, mode, base, seed_kind, chain);
  endtask

  // ---------------------------------------------------------------------------
  // FLUSH AND RESET
  // ---------------------------------------------------------------------------
  // After a flush or reset no beat of the ended job may come out until the
  // next job_start.
  always @(posedge clk) begin
    if (job_start) ended <= 1'b0;
    if (ended && out.valid) begin
      errors++;
      $error("output beat of an ended job at %h", out.addr);
    end
    if (!rst_n && drain.ready) begin
      errors++;
      $error("drain beat accepted in reset");
    end
  end

  typedef enum int {
    AfterStart,
    OutputStalled,  // a beat waits at the output with more in the pipeline
    HalfBeat  // BF16: the even segment waits for its odd partner
  } end_point_e;

  task automatic wait_point(end_point_e point);
    case (point)
      AfterStart: ;
      OutputStalled: @(posedge clk iff (out.valid && !out.ready && u_dut.valid_pipe != '0));
      HalfBeat: @(posedge clk iff (u_dut.last_valid && !u_dut.last_beat.odd_segment));
      default: ;
    endcase
  endtask

  // Runs a job up to the point and ends it there.
  task automatic run_ended(string name, bit by_reset, end_point_e point, int queries,
                           int heads, int dim, out_fmt_e fmt, logic [63:0] base);
    int start_errors;
    bit reached;
    start_errors = errors;
    reached = 0;
    check_fmt = fmt;
    start_job(queries, heads, dim, fmt, ModeAttention, base);
    fork
      begin
        drive_rows(queries, heads, dim, fmt, ModeAttention, base, 0);
        wait (job_done);
      end
      begin
        wait_point(point);
        reached = 1;
      end
    join_any
    disable fork;
    drain.valid <= 1'b0;
    end_job(name, by_reset, reached, start_errors);
  endtask

  task automatic clear_models();
    expected.delete();
    expected_values.delete();
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    init_job_inputs();
    drain.valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

`ifndef GXA_REDUCED
    job(8, 1, 32, OutFp32, ModeAttention, 64'h1000, 0);
    job(8, 1, 32, OutBf16, ModeAttention, 64'h2000, 0);
    job(5, 2, 64, OutBf16, ModeAttention, 64'h1_0000_0040, 0);
    job(12, 3, 96, OutFp32, ModeAttention, 64'h8000, 0);
    job(16, 2, 128, OutBf16, ModeAttention, 64'h4_0000, 0);
    job(64, 1, 128, OutFp32, ModeAttention, 64'h10_0000, 0);
    job(3, 2, 64, OutBf16, ModeAttention, 64'h3000, 1);  // ties to even, l = 1
    job(9, 1, 128, OutBf16, ModeAttention, 64'h5000, 1);
    job(8, 1, 64, OutFp32, ModeAttention, 64'h6000, 2);  // overflow to infinity
    job(8, 1, 64, OutBf16, ModeAttention, 64'h7000, 2);
    job(40, 3, 64, OutBf16, ModePoolSum, 64'h9000, 0);  // pooled rows, all lanes sent
    job(1, 4, 128, OutFp32, ModePoolMean, 64'ha000, 0);
    job(2, 2, 32, OutBf16, ModePoolMax, 64'hb000, 1);
    job(16, 2, 128, OutFp32, ModeAttention, 64'h2_0000, 3);  // subnormal results
    job(16, 2, 128, OutBf16, ModeAttention, 64'h2_4000, 3);
    job(1, 2, 64, OutFp32, ModePoolMean, 64'h2_8000, 3);

    // back to back, each job_start in the cycle after the last output beat
    job(16, 1, 128, OutBf16, ModeAttention, 64'hc000, 0, 1);
    job(8, 2, 64, OutFp32, ModeAttention, 64'hd000, 2, 1);  // flags must clear
    job(3, 1, 32, OutBf16, ModePoolMax, 64'he000, 0, 1);
    job(24, 1, 96, OutFp32, ModeAttention, 64'hf000, 0);

    // flush and reset in mid-job, each followed by a job that must be correct
    run_ended("flush after job_start", 0, AfterStart, 16, 1, 128, OutFp32, 64'h1_0000);
    job(8, 1, 64, OutFp32, ModeAttention, 64'h1_1000, 0);
    run_ended("flush with the output stalled", 0, OutputStalled, 16, 2, 128, OutFp32, 64'h1_2000);
    job(8, 1, 128, OutBf16, ModeAttention, 64'h1_3000, 0);
    run_ended("flush with half a BF16 beat", 0, HalfBeat, 16, 2, 128, OutBf16, 64'h1_4000);
    job(8, 1, 128, OutBf16, ModeAttention, 64'h1_5000, 1);
    run_ended("reset with the output stalled", 1, OutputStalled, 16, 2, 128, OutBf16, 64'h1_6000);
    job(8, 2, 64, OutBf16, ModeAttention, 64'h1_7000, 0);
    run_ended("reset with half a BF16 beat", 1, HalfBeat, 16, 2, 64, OutBf16, 64'h1_8000);
    job(12, 1, 96, OutFp32, ModeAttention, 64'h1_9000, 0);
`else
    // two query lanes and 32 dimensions; head_dim is always 32
    job(4, 1, 32, OutFp32, ModeAttention, 64'h1000, 0);
    job(4, 2, 32, OutBf16, ModeAttention, 64'h2000, 0);
    job(3, 2, 32, OutFp32, ModeAttention, 64'h1_0000_0040, 0);
    job(1, 2, 32, OutBf16, ModeAttention, 64'h3000, 1);  // ties to even, l = 1
    job(2, 1, 32, OutFp32, ModeAttention, 64'h6000, 2);  // overflow to infinity
    job(2, 1, 32, OutBf16, ModeAttention, 64'h7000, 2);
    job(4, 2, 32, OutBf16, ModePoolSum, 64'h9000, 0);
    job(1, 2, 32, OutFp32, ModePoolMean, 64'ha000, 0);
    job(2, 2, 32, OutBf16, ModePoolMax, 64'hb000, 1);
    job(4, 2, 32, OutFp32, ModeAttention, 64'h2_0000, 3);  // subnormal results
    job(4, 2, 32, OutBf16, ModeAttention, 64'h2_4000, 3);
    job(4, 2, 32, OutBf16, ModeAttention, 64'hc000, 0, 1);
    job(2, 2, 32, OutFp32, ModeAttention, 64'hd000, 2, 1);
    job(3, 1, 32, OutBf16, ModePoolMax, 64'he000, 0, 1);
    job(4, 1, 32, OutFp32, ModeAttention, 64'hf000, 0);
    run_ended("flush after job_start", 0, AfterStart, 4, 2, 32, OutFp32, 64'h1_0000);
    job(4, 1, 32, OutFp32, ModeAttention, 64'h1_1000, 0);
    run_ended("flush with the output stalled", 0, OutputStalled, 4, 2, 32, OutFp32, 64'h1_2000);
    job(4, 1, 32, OutBf16, ModeAttention, 64'h1_3000, 0);
    run_ended("reset with the output stalled", 1, OutputStalled, 4, 2, 32, OutFp32, 64'h1_6000);
    job(3, 2, 32, OutBf16, ModeAttention, 64'h1_7000, 0);
`endif

    $display("normalizer: %0d beats checked, %0d BF16 beats compared bit for bit", beats_checked,
             ties_checked);
    finish_test(beats_checked > 0);
  end

  initial watchdog();

endmodule
