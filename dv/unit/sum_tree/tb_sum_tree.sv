// Sum tree against a real-valued dot product, with stalls, special values and the fixed latency.
module tb_sum_tree;
  import gxa_pkg::*;

  localparam int unsigned Inputs = DimLanes;
  localparam int unsigned Latency = SumTreeStages;
  localparam int unsigned Vectors = 3000;
  localparam int unsigned WatchdogCycles = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic en;
  bf16_t [Inputs-1:0] a;
  bf16_t [Inputs-1:0] b;
  logic [Inputs-1:0] lane_en;
  fp32_t sum;

  gxa_sum_tree #(
      .Inputs(Inputs)
  ) u_dut (
      .clk    (clk),
      .en     (en),
      .a      (a),
      .b      (b),
      .lane_en(lane_en),
      .sum    (sum)
  );

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  typedef enum int {
    ExpectNumber,
    ExpectNan,
    ExpectPosInf,
    ExpectNegInf
  } expect_kind_e;

  typedef struct {
    expect_kind_e kind;
    real value;
    real tolerance;  // alignment truncation, rounding added at the check
    int unsigned case_id;
  } expected_t;

  function automatic real bf16_value(bf16_t x);
    real magnitude;
    int exponent;
    if (x[14:7] == 8'd0) return 0.0;
    // The exponent goes through a variable because a cast inside ** stops Verilator.
    exponent = int'(x[14:7]) - 127;
    magnitude = (1.0 + real'(x[6:0]) / 128.0) * (2.0 ** exponent);
    return x[15] ? -magnitude : magnitude;
  endfunction

  function automatic real fp32_value(fp32_t x);
    real magnitude;
    int exponent;
    if (x[30:23] == 8'd0) return 0.0;
    exponent = int'(x[30:23]) - 127;
    magnitude = (1.0 + real'(x[22:0]) / 8388608.0) * (2.0 ** exponent);
    return x[31] ? -magnitude : magnitude;
  endfunction

  function automatic expected_t model(bf16_t [Inputs-1:0] x, bf16_t [Inputs-1:0] y,
                                      logic [Inputs-1:0] enable, int unsigned case_id);
    expected_t result;
    bit nan, pos_inf, neg_inf;
    int  exp_max;
    int  nonzero;
    real total;
    nan = 0;
    pos_inf = 0;
    neg_inf = 0;
    exp_max = 0;
    nonzero = 0;
    total = 0.0;
    for (int lane = 0; lane < Inputs; lane++) begin
      bit x_inf, y_inf, x_nan, y_nan, x_zero, y_zero;
      if (!enable[lane]) continue;
      x_zero = x[lane][14:7] == 0;
      y_zero = y[lane][14:7] == 0;
      x_inf  = x[lane][14:7] == 8'hff && x[lane][6:0] == 0;
      y_inf  = y[lane][14:7] == 8'hff && y[lane][6:0] == 0;
      x_nan  = x[lane][14:7] == 8'hff && x[lane][6:0] != 0;
      y_nan  = y[lane][14:7] == 8'hff && y[lane][6:0] != 0;
      if (x_nan || y_nan || (x_inf && y_zero) || (x_zero && y_inf)) nan = 1;
      else if (x_inf || y_inf) begin
        if (x[lane][15] ^ y[lane][15]) neg_inf = 1;
        else pos_inf = 1;
      end else if (!x_zero && !y_zero) begin
        nonzero++;
        if (int'(x[lane][14:7]) + int'(y[lane][14:7]) > exp_max)
          exp_max = int'(x[lane][14:7]) + int'(y[lane][14:7]);
        total += bf16_value(x[lane]) * bf16_value(y[lane]);
      end
    end
    result.case_id = case_id;
    result.value = total;
    result.tolerance = (nonzero == 0) ? 0.0 : real'(nonzero) * (2.0 ** (exp_max - 277));
    if (nan || (pos_inf && neg_inf)) result.kind = ExpectNan;
    else if (pos_inf) result.kind = ExpectPosInf;
    else if (neg_inf) result.kind = ExpectNegInf;
    else result.kind = ExpectNumber;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  localparam int unsigned Cases = 7;
  string case_names[Cases] = '{
      "random moderate",
      "random extreme exponents",
      "cancellation",
      "all zero and subnormal",
      "non-finite in disabled lanes",
      "non-finite operands",
      "single lane"
  };

  function automatic bf16_t random_bf16(int exp_low, int exp_high);
    return {1'($urandom), 8'($urandom_range(exp_high, exp_low)), 7'($urandom)};
  endfunction

  task automatic make_vector(int unsigned case_id);
    int lane_count;
    lane_en = '1;
    for (int lane = 0; lane < Inputs; lane++) begin
      a[lane] = random_bf16(110, 140);
      b[lane] = random_bf16(110, 140);
    end
    case (case_id)
      1: begin
        for (int lane = 0; lane < Inputs; lane++) begin
          a[lane] = random_bf16(1, 254);
          b[lane] = random_bf16(1, 254);
        end
      end
      2: begin
        // pairs that cancel, plus a few small residues
        for (int lane = 0; lane < Inputs; lane += 2) begin
          a[lane+1] = a[lane] ^ 16'h8000;
          b[lane+1] = b[lane];
        end
        for (int count = 0; count < 3; count++) begin
          int lane = $urandom_range(Inputs - 1, 0);
          a[lane] = random_bf16(90, 110);
        end
      end
      3: begin
        for (int lane = 0; lane < Inputs; lane++) begin
          a[lane] = ($urandom_range(1, 0) != 0) ? {1'($urandom), 8'd0, 7'($urandom)} : a[lane];
          b[lane] = ($urandom_range(1, 0) != 0) ? 16'h0000 : {1'($urandom), 8'd0, 7'($urandom)};
        end
      end
      4: begin
        lane_count = $urandom_range(Inputs, 1);
        for (int lane = lane_count; lane < Inputs; lane++) begin
          lane_en[lane] = 1'b0;
          a[lane] = ($urandom_range(1, 0) != 0) ? 16'h7f80 : 16'h7fc1;
          b[lane] = ($urandom_range(1, 0) != 0) ? 16'hff80 : 16'h0000;
        end
      end
      5: begin
        for (int count = 0; count < 2; count++) begin
          int lane = $urandom_range(Inputs - 1, 0);
          case ($urandom_range(
              3, 0
          ))
            0: a[lane] = 16'h7f80;
            1: a[lane] = 16'hff80;
            2: b[lane] = 16'h7fa0;
            default: begin
              a[lane] = 16'h7f80;
              b[lane] = 16'h0000;
            end
          endcase
        end
      end
      6: begin
        lane_en = '0;
        lane_en[$urandom_range(Inputs-1, 0)] = 1'b1;
        for (int lane = 0; lane < Inputs; lane++) begin
          a[lane] = random_bf16(1, 254);
          b[lane] = random_bf16(1, 254);
        end
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // CHECK
  // ---------------------------------------------------------------------------
  expected_t expected[$];
  int unsigned enabled_edges;
  int unsigned checked;
  int unsigned errors;
  int unsigned case_checked[Cases];
  real worst_error_ratio;  // error over its allowed bound

  function automatic bit result_ok(expected_t want, fp32_t seen, output real error_ratio);
    real seen_value, ulp, bound, error;
    int exponent;
    error_ratio = 0.0;
    case (want.kind)
      ExpectNan: return seen[30:23] == 8'hff && seen[22:0] != 0;
      ExpectPosInf: return seen == 32'h7f80_0000;
      ExpectNegInf: return seen == 32'hff80_0000;
      default: ;
    endcase
    if (want.value >= 2.0 ** 128 || want.value <= -(2.0 ** 128)) begin
      return seen == (want.value > 0 ? 32'h7f80_0000 : 32'hff80_0000);
    end
    if (seen[30:23] == 8'hff) begin
      return (want.value + want.tolerance >= 3.4028234e38) || (want.value - want.tolerance <= -3.4028234e38);
    end
    seen_value = fp32_value(seen);
    exponent = (seen[30:23] == 0) ? -126 : int'(seen[30:23]) - 150;
    ulp = 2.0 ** exponent;
    bound = want.tolerance + 0.5 * ulp;
    if (want.value != 0.0 && (want.value < 2.0 ** -126 && want.value > -(2.0 ** -126)))
      bound += 2.0 ** -126;
    error = (seen_value > want.value) ? seen_value - want.value : want.value - seen_value;
    error_ratio = error / bound;
    if (want.value == 0.0 && want.tolerance == 0.0) return seen[30:0] == 0;
    return (seen_value - want.value <= bound) && (want.value - seen_value <= bound);
  endfunction

  always @(negedge clk) begin
    real error_ratio;
    if (enabled_edges >= Latency && checked < enabled_edges - Latency + 1 &&
        checked < expected.size()) begin
      if (!result_ok(expected[checked], sum, error_ratio)) begin
        errors++;
        if (errors < 10)
          $error(
              "vector %0d (%s): seen %h (%g), expected %g +- %g kind %0d",
              checked,
              case_names[expected[checked].case_id],
              sum,
              fp32_value(
                  sum
              ),
              expected[checked].value,
              expected[checked].tolerance,
              expected[checked].kind
          );
      end
      if (error_ratio > worst_error_ratio) worst_error_ratio = error_ratio;
      case_checked[expected[checked].case_id]++;
      checked++;
    end
  end

  always @(posedge clk) if (en) enabled_edges <= enabled_edges + 1;

  initial begin
    int unsigned issued;
    int unsigned cycles;
    enabled_edges = 0;
    checked = 0;
    errors = 0;
    issued = 0;
    worst_error_ratio = 0.0;
    en = 1'b0;
    a = '0;
    b = '0;
    lane_en = '0;
    cycles = 0;
    while (checked < Vectors && cycles < WatchdogCycles) begin
      @(negedge clk);
      #0.1;
      cycles++;
      // full rate for the first part, then random stalls
      en = (issued < Vectors / 2) ? 1'b1 : ($urandom_range(3, 0) != 0);
      if (en) begin
        int unsigned case_id;
        case_id = (issued < Vectors) ? $urandom_range(Cases - 1, 0) : 0;
        make_vector(case_id);
        expected.push_back(model(a, b, lane_en, case_id));
        issued++;
      end
    end
    if (cycles >= WatchdogCycles) begin
      $error("watchdog: %0d cycles, %0d results checked", cycles, checked);
      errors++;
    end
    for (int case_id = 0; case_id < Cases; case_id++) begin
      $display("case %s: %0d vectors checked", case_names[case_id], case_checked[case_id]);
      if (case_checked[case_id] == 0) begin
        $error("case %s never ran", case_names[case_id]);
        errors++;
      end
    end
    $display("largest error: %0.3f of its bound (products x window step + half an ulp)",
             worst_error_ratio);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED errors=%0d", errors);
    $finish;
  end

endmodule
