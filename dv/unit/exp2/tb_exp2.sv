// Exp2 lane over the whole FP32 input range against a real-valued model.
module tb_exp2;
  import gxa_pkg::*;
  import gxa_fp32_real_pkg::*;

  localparam int unsigned Latency = 6;
  localparam int unsigned RandomInputs = 200000;
  localparam int unsigned SweepInputs = 65536;
  localparam real MaxRelError = 2.0 ** -18;
  localparam int unsigned WatchdogCycles = 2 * (RandomInputs + SweepInputs) + 1000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic  en;
  fp32_t x;
  fp32_t p;

  gxa_exp2 u_dut (
      .clk(clk),
      .en (en),
      .x  (x),
      .p  (p)
  );

  function automatic real fp32_value(fp32_t value);
    real magnitude;
    int exponent;
    if (value[30:23] == 8'd0) return 0.0;
    // The exponent goes through a variable because a cast inside ** stops Verilator.
    exponent = int'(value[30:23]) - 127;
    magnitude = (1.0 + real'(value[22:0]) / 8388608.0) * (2.0 ** exponent);
    return value[31] ? -magnitude : magnitude;
  endfunction

  fp32_t inputs[$];
  int unsigned enabled_edges;
  int unsigned checked;
  int unsigned errors;
  int unsigned flushed;
  real worst_rel_error;
  fp32_t worst_input;

  // ---------------------------------------------------------------------------
  // CHECK
  // ---------------------------------------------------------------------------
  task automatic check(fp32_t input_value, fp32_t seen);
    real exact, seen_value, rel_error;
    bit ok;
    bit is_nan;
    is_nan = input_value[30:23] == 8'hff && input_value[22:0] != 0;
    if (is_nan) begin
      ok = seen[30:23] == 8'hff && seen[22:0] != 0;
    end else if (input_value == 32'hff80_0000) begin
      ok = seen == 32'd0;
    end else if (input_value == 32'h7f80_0000 || (!input_value[31] && fp32_value(
            input_value
        ) >= 128.0)) begin
      ok = seen == 32'h7f80_0000;
    end else begin
      exact = 2.0 ** fp32_value(input_value);
      if (exact < 2.0 ** -126 * (1.0 - MaxRelError)) begin
        ok = seen == 32'd0;
        flushed++;
      end else if (exact < 2.0 ** -126 * (1.0 + MaxRelError) && seen == 32'd0) begin
        ok = 1'b1;
      end else begin
        seen_value = fp32_value(seen);
        rel_error  = (seen_value - exact) / exact;
        if (rel_error < 0) rel_error = -rel_error;
        ok = rel_error <= MaxRelError && !seen[31];
        if (rel_error > worst_rel_error) begin
          worst_rel_error = rel_error;
          worst_input = input_value;
        end
      end
    end
    if (!ok) begin
      errors++;
      if (errors < 10)
        $error(
            "x %h (%g): p %h (%g)", input_value, fp32_value(input_value), seen, fp32_value(seen)
        );
    end
  endtask

  always @(negedge clk) begin
    if (enabled_edges >= Latency && checked + Latency < enabled_edges + 1 && checked < inputs.size()) begin
      check(inputs[checked], p);
      checked++;
    end
  end

  always @(posedge clk) if (en) enabled_edges <= enabled_edges + 1;

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic fp32_t next_input(int unsigned index);
    if (index < SweepInputs) begin
      // evenly spaced over [-1, 0) and over [-160, -96)
      if (index < SweepInputs / 2)
        return real_to_fp32_bits(-real'(index) / real'(SweepInputs / 2));
      return real_to_fp32_bits(
          -96.0 - 64.0 * real'(index - SweepInputs / 2) / real'(SweepInputs / 2)
      );
    end
    case ($urandom_range(
        19, 0
    ))
      0: return 32'h8000_0000;
      1: return 32'h0000_0000;
      2: return 32'hff80_0000;
      3: return 32'h7f80_0000;
      4: return {1'($urandom), 8'hff, 23'($urandom_range(32'h7fffff, 1))};
      5: return {1'b0, 8'($urandom_range(134, 0)), 23'($urandom)};
      6, 7, 8: return {1'b1, 8'($urandom), 23'($urandom)};
      default: return {1'b1, 8'($urandom_range(134, 90)), 23'($urandom)};
    endcase
  endfunction

  initial begin
    int unsigned issued;
    int unsigned cycles;
    enabled_edges = 0;
    checked = 0;
    errors = 0;
    flushed = 0;
    worst_rel_error = 0.0;
    issued = 0;
    cycles = 0;
    en = 1'b0;
    x = '0;
    while (checked < SweepInputs + RandomInputs && cycles < WatchdogCycles) begin
      @(negedge clk);
      #0.1;
      cycles++;
      en = (issued >= SweepInputs + RandomInputs) || ($urandom_range(7, 0) != 0);
      if (en) begin
        x = next_input(issued);
        inputs.push_back(x);
        issued++;
      end
    end
    if (cycles >= WatchdogCycles) begin
      $error("watchdog: %0d cycles, %0d results checked", cycles, checked);
      errors++;
    end
    $display("inputs checked: %0d, flushed to zero: %0d", checked, flushed);
    $display("largest relative error: %e (2^%0.2f) at x = %h (%g), limit 2^-18", worst_rel_error,
             $ln(worst_rel_error) / $ln(2.0), worst_input, fp32_value(worst_input));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
