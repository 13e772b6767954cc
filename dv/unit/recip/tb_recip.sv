// Reciprocal over every exponent and random mantissas against 1.0 / x in double precision.
module tb_recip;
  import gxa_pkg::*;
  import gxa_fp32_real_pkg::*;

  localparam int unsigned Latency = 6;
  localparam int unsigned SamplesPerExponent = 400;
  localparam real UlpLimit = 1.0;  // worst error allowed, in ulps of the result
  localparam int unsigned WatchdogCycles = 400000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic en;
  fp32_t x, y;

  gxa_recip u_recip (
      .clk(clk),
      .en (en),
      .x  (x),
      .y  (y)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  function automatic real fp32_to_real(fp32_t value);
    return fp32_bits_to_real(value);
  endfunction

  // error of y against 1/x, in ulps of the exact result's binade
  function automatic real ulp_error(fp32_t input_value, fp32_t result);
    real exact, got, ulp;
    int exponent;
    exact = 1.0 / fp32_to_real(input_value);
    got = fp32_to_real(result);
    exponent = $floor($ln(exact < 0 ? -exact : exact) / $ln(2.0));
    ulp = 2.0 ** (exponent - 23);
    return ((got - exact) < 0 ? exact - got : got - exact) / ulp;
  endfunction

  fp32_t sent[$];
  int unsigned errors = 0;
  int unsigned checked = 0;
  real worst_ulps = 0.0;
  real worst_relative = 0.0;
  fp32_t worst_input = '0;
  int unsigned exact_powers = 0;

  task automatic check(fp32_t input_value, fp32_t result);
    real exact, relative, ulps;
    logic [7:0] exponent;
    exponent = input_value[30:23];
    checked++;
    if (exponent == 8'hff && input_value[22:0] != '0) begin
      if (result !== Fp32QuietNan) begin
        errors++;
        $error("1/%h: got %h expected NaN", input_value, result);
      end
    end else if (exponent == 8'hff) begin
      if (result !== {input_value[31], 31'd0}) begin
        errors++;
        $error("1/%h: got %h expected signed zero", input_value, result);
      end
    end else if (exponent == 8'd0) begin
      if (result !== {input_value[31], 8'hff, 23'd0}) begin
        errors++;
        $error("1/%h: got %h expected signed infinity", input_value, result);
      end
    end else if (exponent >= 8'd253 && !(exponent == 8'd253 && input_value[22:0] == '0)) begin
      // 1/x below the smallest normal flushes
      if (result !== {input_value[31], 31'd0}) begin
        errors++;
        $error("1/%h: got %h expected flushed zero", input_value, result);
      end
    end else begin
      exact = 1.0 / fp32_to_real(input_value);
      relative = (fp32_to_real(result) - exact) / exact;
      if (relative < 0) relative = -relative;
      ulps = ulp_error(input_value, result);
      if (ulps > worst_ulps) begin
        worst_ulps  = ulps;
        worst_input = input_value;
      end
      if (relative > worst_relative) worst_relative = relative;
      if (ulps > UlpLimit || result[31] != input_value[31]) begin
        errors++;
        if (errors < 20) $error("1/%h: got %h, %f ulps", input_value, result, ulps);
      end
      if (input_value[22:0] == '0) begin
        if (result[22:0] != '0) begin
          errors++;
          $error("1/%h: power of two not exact, got %h", input_value, result);
        end else exact_powers++;
      end
    end
  endtask

  // pipeline model: the result of the input taken Latency enabled edges ago
  task automatic apply(fp32_t value, logic enable);
    x  <= value;
    en <= enable;
    @(posedge clk);
    #0.1;
    if (enable) begin
      sent.push_back(value);
      if (sent.size() > Latency) begin
        void'(sent.pop_front());
      end
      if (sent.size() == Latency) check(sent[0], y);
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  initial begin
    fp32_t value;
    en = 1'b0;
    x  = '0;
    repeat (2) @(posedge clk);

    // prime the pipeline so every later check has a full history
    repeat (Latency - 1) apply(Fp32One, 1'b1);

    for (int exponent = 0; exponent < 256; exponent++) begin
      for (int unsigned sample = 0; sample < SamplesPerExponent; sample ++) begin
        value = $urandom();
        value[30:23] = 8'(exponent);
        if (sample == 0) value[22:0] = '0;
        if (sample == 1) value[22:0] = '1;
        apply(value, $urandom_range(0, 7) != 0);
      end
    end
    repeat (Latency) apply(Fp32One, 1'b1);

    $display("recip: %0d checks, worst %f ulps (relative %e) at x = %h, %0d exact powers of two",
             checked, worst_ulps, worst_relative, worst_input, exact_powers);
    if (errors == 0 && checked > 256 * SamplesPerExponent / 2) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
