// One value lane driven cycle by cycle: rescale, partial sums, gating and pooled max.
module tb_value_lane;
  import gxa_pkg::*;
  import gxa_fp32_real_pkg::*;

  import "DPI-C" function int unsigned ref_fp32_add_gradual(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned ref_fp32_mul_results(
    input int unsigned a,
    input int unsigned b
  );

  localparam int unsigned ShiftW = 9;
  localparam int unsigned RandomPhases = 3000;
  localparam int unsigned WatchdogCycles = 1000000;
  localparam fp32_t NegZero = 32'h8000_0000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;

  logic max_mode;
  fp32_t prob, value;
  logic gate;
  logic hold_load;
  fp32_t hold_value;
  logic rescale;
  logic [ShiftW-1:0] shift;
  logic shift_flush;
  logic mac_first_next;
  logic capture_early, capture_late, early_empty;
  fp32_t drain_early, drain_late;

  gxa_value_lane u_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .max_mode_next (max_mode),
      .prob          (prob),
      .value         (value),
      .gate          (gate),
      .hold_load     (hold_load),
      .hold_value    (hold_value),
      .rescale       (rescale),
      .shift         (shift),
      .shift_flush   (shift_flush),
      .mac_first_next(mac_first_next),
      .capture_early (capture_early),
      .capture_late  (capture_late),
      .early_empty   (early_empty),
      .drain_early   (drain_early),
      .drain_late    (drain_late)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // h x 2^-shift in real arithmetic, subnormal results kept
  function automatic fp32_t ref_rescale(fp32_t hold, int shift_amount, logic flush);
    real scaled;
    if (flush) return {hold[31], 31'd0};
    if (hold[30:23] == 8'hff) return hold;
    scaled = fp32_bits_to_real(hold) * (2.0 ** (-shift_amount));
    return real_to_fp32_bits(scaled);
  endfunction

  function automatic fp32_t ref_max(fp32_t left, fp32_t right);
    if ((left[30:23] == 8'hff && left[22:0] != 0) || (right[30:23] == 8'hff && right[22:0] != 0))
      return Fp32QuietNan;
    return (fp32_bits_to_real(right) > fp32_bits_to_real(left)) ? right : left;
  endfunction

  function automatic fp32_t combine(fp32_t partial, fp32_t addend, logic use_max);
    return use_max ? ref_max(partial, addend) : ref_add_exact(partial, addend);
  endfunction

  function automatic fp32_t ref_add_exact(fp32_t left, fp32_t right);
    return ref_fp32_add_gradual(left, right);
  endfunction

  // ---------------------------------------------------------------------------
  // PHASE DRIVER
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned phases = 0;
  int unsigned subnormal_rescales = 0;
  int unsigned gated_tokens = 0;
  int zero_shifts[5] = '{0, 1, 2, 173, 300};

  // slots of a phase: a token (p, v) or a bubble, gated slots add the identity
  typedef struct {
    fp32_t p;
    fp32_t v;
    logic  gated;
  } slot_t;

  task automatic idle_inputs();
    prob <= '0;
    value <= '0;
    gate <= 1'b1;
    hold_load <= 1'b0;
    rescale <= 1'b0;
    mac_first_next <= 1'b0;
    capture_early <= 1'b0;
    capture_late <= 1'b0;
    early_empty <= 1'b0;
  endtask

  task automatic run_phase(string name, fp32_t hold, int shift_amount, logic flush, logic use_max,
                           slot_t slots[$], output fp32_t folded);
    fp32_t identity, start, partial[2], addend, expected_early, expected_late, expected;
    int unsigned count;
    count = slots.size();
    identity = use_max ? Fp32NegInf : NegZero;

    // expected partials
    start = use_max ? hold : ref_rescale(hold, shift_amount, flush);
    partial[0] = start;
    partial[1] = identity;
    for (int unsigned index = 0; index < count; index++) begin
      addend = slots[index].gated ? identity : ref_fp32_mul_results(slots[index].p, slots[index].v);
      partial[index%2] = combine(partial[index%2], addend, use_max);
    end
    expected_late = partial[(count-1)%2];
    expected_early = (count == 1) ? identity : partial[count%2];
    expected = combine(expected_early, expected_late, use_max);

    // hold load, then rescale as the first product leaves the multiplier
    max_mode   <= use_max;
    hold_load  <= 1'b1;
    hold_value <= hold;
    @(posedge clk);
    idle_inputs();
    for (int unsigned index = 0; index <= count + 3; index++) begin
      idle_inputs();
      if (index < count) begin
        prob  <= slots[index].p;
        value <= slots[index].v;
        gate  <= slots[index].gated;
      end
      if (index == 1) begin
        rescale <= !use_max;
        shift <= ShiftW'(shift_amount);
        shift_flush <= flush;
      end
      mac_first_next <= index == 1;
      capture_early <= index == count + 2;
      early_empty <= index == count + 2 && count == 1;
      capture_late <= index == count + 3;
      @(posedge clk);
    end
    idle_inputs();
    @(posedge clk);

    folded = combine(drain_early, drain_late, use_max);
    if (drain_early !== expected_early || drain_late !== expected_late) begin
      errors++;
      $error("%s: partials %h %h, expected %h %h", name, drain_early, drain_late, expected_early,
             expected_late);
    end
    if (folded !== expected) begin
      errors++;
      $error("%s: folded %h expected %h", name, folded, expected);
    end
    phases++;
  endtask

  function automatic fp32_t random_fp32(int low_exponent, int high_exponent);
    fp32_t result;
    result = $urandom();
    result[30:23] = 8'($urandom_range(low_exponent, high_exponent));
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  initial begin
    slot_t slots[$];
    fp32_t folded, hold;
    int shift_amount;
    idle_inputs();
    max_mode = 1'b0;
    shift = '0;
    shift_flush = 1'b0;
    hold_value = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // rescale boundaries: an exponent field at or below the shift gives a subnormal
    for (int exponent = 1; exponent < 255; exponent += 7) begin
      for (int delta = -1; delta <= 1; delta++) begin
        shift_amount = exponent + delta;
        if (shift_amount < 0) continue;
        hold  = random_fp32(exponent, exponent);
        slots = '{'{p: '0, v: '0, gated: 1'b1}, '{p: '0, v: '0, gated: 1'b1}};
        run_phase($sformatf("rescale e%0d s%0d", exponent, shift_amount), hold, shift_amount, 1'b0,
                  1'b0, slots, folded);
        if (shift_amount >= exponent) subnormal_rescales++;
      end
    end

    // zero stays zero at any shift, including 1
    foreach (zero_shifts[index]) begin
      slots = '{'{p: Fp32One, v: 32'h4000_0000, gated: 1'b0}};
      run_phase("zero hold", '0, zero_shifts[index], 1'b0, 1'b0, slots, folded);
      if (folded != 32'h4000_0000) begin
        errors++;
        $error("zero hold: %h", folded);
      end
    end

    // scores -60 then +60: l of about 1 (field 126 or 127) rescaled by 173 flushes
    slots = '{
        '{p: Fp32One, v: 32'h3fc0_0000, gated: 1'b0},
        '{p: 32'h3f00_0000, v: Fp32One, gated: 1'b0}
    };
    run_phase("shift 173 on l near 1", 32'h3f7f_0000, 173, 1'b0, 1'b0, slots, folded);
    if (folded != 32'h4000_0000) begin
      errors++;
      $error("shift 173: old value leaked, %h", folded);
    end
    run_phase("shift 173 on 2^45", 32'h5600_0000, 173, 1'b0, 1'b0, slots, folded);
    run_phase("shift flush", 32'h4120_0000, 3, 1'b1, 1'b0, slots, folded);

    // zero addends, signed zeros, and a masked token with stale non-finite data
    slots = '{
        '{p: '0, v: 32'h4000_0000, gated: 1'b0},
        '{p: 32'h3f00_0000, v: 32'h8000_0000, gated: 1'b0},
        '{p: Fp32One, v: Fp32QuietNan, gated: 1'b1},
        '{p: Fp32One, v: 32'h7f80_0000, gated: 1'b1},
        '{p: 32'h3e80_0000, v: 32'hc000_0000, gated: 1'b0}
    };
    gated_tokens += 2;
    run_phase("zero addends and masked stale rows", 32'hbf80_0000, 0, 1'b0, 1'b0, slots, folded);
    if (folded != 32'hbfc0_0000) begin
      errors++;
      $error("masked tokens leaked: %h", folded);
    end

    // a phase of masked tokens only leaves the rescaled hold value
    slots = '{
        '{p: Fp32One, v: Fp32NegInf, gated: 1'b1},
        '{p: Fp32One, v: Fp32QuietNan, gated: 1'b1}
    };
    gated_tokens += 2;
    run_phase("all masked", 32'h4100_0000, 1, 1'b0, 1'b0, slots, folded);
    if (folded != 32'h4080_0000) begin
      errors++;
      $error("all masked: %h", folded);
    end

    // pooled max over a negative column, masked rows holding the lane
    slots = '{
        '{p: Fp32One, v: 32'hc040_0000, gated: 1'b0},
        '{p: Fp32One, v: 32'h4700_0000, gated: 1'b1},
        '{p: Fp32One, v: 32'hc000_0000, gated: 1'b0},
        '{p: Fp32One, v: 32'hc100_0000, gated: 1'b0}
    };
    gated_tokens++;
    run_phase("pooled max negative", Fp32NegInf, 0, 1'b0, 1'b1, slots, folded);
    if (folded != 32'hc000_0000) begin
      errors++;
      $error("pooled max negative column: %h", folded);
    end
    slots = '{'{p: Fp32One, v: 32'hc1a0_0000, gated: 1'b0}};
    run_phase("pooled max one row", Fp32NegInf, 0, 1'b0, 1'b1, slots, folded);
    if (folded != 32'hc1a0_0000) begin
      errors++;
      $error("pooled max one row: %h", folded);
    end
    slots = '{'{p: Fp32One, v: 32'h4000_0000, gated: 1'b1}};
    run_phase("pooled max masked only", Fp32NegInf, 0, 1'b0, 1'b1, slots, folded);
    if (folded != Fp32NegInf) begin
      errors++;
      $error("pooled max masked only: %h", folded);
    end

    // random phases of 1 to 64 slots, a quarter of them with products and sums
    // below the smallest normal
    for (int unsigned phase = 0; phase < RandomPhases; phase++) begin
      logic use_max;
      logic tiny_phase;
      int unsigned count;
      use_max = $urandom_range(0, 5) == 0;
      tiny_phase = $urandom_range(0, 3) == 0;
      count   = $urandom_range(1, 64);
      slots   = {};
      for (int unsigned index = 0; index < count; index++) begin
        slot_t slot;
        slot.p = use_max ? Fp32One : random_fp32(100, 127);
        slot.v = tiny_phase ? random_fp32(1, 40) : random_fp32(110, 140);
        slot.gated = $urandom_range(0, 7) == 0;
        if (slot.gated && $urandom_range(0, 1) == 1) slot.v = Fp32QuietNan;
        slots.push_back(slot);
      end
      hold = use_max ? (($urandom_range(0, 1) == 1) ? Fp32NegInf : random_fp32(110, 140)) :
          random_fp32(90, 160);
      if (tiny_phase && !use_max) hold = random_fp32(0, 30);
      run_phase($sformatf("random phase %0d", phase), hold, $urandom_range(0, 40), $urandom_range(
                0, 20) == 0, use_max, slots, folded);
    end

    $display("value_lane: %0d phases, %0d subnormal rescales, %0d directed masked tokens", phases,
             subnormal_rescales, gated_tokens);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
