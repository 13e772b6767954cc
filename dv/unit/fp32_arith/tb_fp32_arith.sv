// Random, special and boundary operands for the FP32 adder and multiplier against the host FPU.
module tb_fp32_arith;
  import gxa_pkg::*;

  import "DPI-C" function int unsigned ref_fp32_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned ref_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned ref_fp32_add_gradual(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned ref_fp32_mul_gradual(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned ref_fp32_mul_results(
    input int unsigned a,
    input int unsigned b
  );

  localparam int unsigned RandomPairs = 200000;
  localparam int unsigned WatchdogCycles = 2000000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic en;
  fp32_t a, b, sum, product, product_late;
  fp32_t sum_gradual, product_gradual, product_gradual_late;
  fp32_t product_results, product_results_late;

  gxa_fp32_add u_add (
      .clk(clk),
      .en (en),
      .a  (a),
      .b  (b),
      .sum(sum)
  );

  gxa_fp32_mul u_mul (
      .clk    (clk),
      .en     (en),
      .a      (a),
      .b      (b),
      .product(product)
  );

  gxa_fp32_mul #(
      .Stages(2)
  ) u_mul_late (
      .clk    (clk),
      .en     (en),
      .a      (a),
      .b      (b),
      .product(product_late)
  );

  // ---------------------------------------------------------------------------
  // GRADUAL UNDERFLOW
  // ---------------------------------------------------------------------------
  gxa_fp32_add #(
      .Subnormals(1'b1)
  ) u_add_gradual (
      .clk(clk),
      .en (en),
      .a  (a),
      .b  (b),
      .sum(sum_gradual)
  );

  gxa_fp32_mul #(
      .Subnormals(1'b1)
  ) u_mul_gradual (
      .clk    (clk),
      .en     (en),
      .a      (a),
      .b      (b),
      .product(product_gradual)
  );

  gxa_fp32_mul #(
      .Stages    (2),
      .Subnormals(1'b1)
  ) u_mul_gradual_late (
      .clk    (clk),
      .en     (en),
      .a      (a),
      .b      (b),
      .product(product_gradual_late)
  );

  gxa_fp32_mul #(
      .Subnormals       (1'b1),
      .SubnormalOperands(1'b0)
  ) u_mul_results (
      .clk    (clk),
      .en     (en),
      .a      (a),
      .b      (b),
      .product(product_results)
  );

  gxa_fp32_mul #(
      .Stages           (2),
      .Subnormals       (1'b1),
      .SubnormalOperands(1'b0)
  ) u_mul_results_late (
      .clk    (clk),
      .en     (en),
      .a      (a),
      .b      (b),
      .product(product_results_late)
  );

  // ---------------------------------------------------------------------------
  // OPERAND CLASSES
  // ---------------------------------------------------------------------------
  fp32_t specials[$] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h0000_0001,
      32'h807f_ffff,
      32'h0040_0000,
      32'h0080_0000,
      32'h8080_0000,
      32'h0080_0001,
      32'h7f7f_ffff,
      32'hff7f_ffff,
      32'h7f00_0000,
      32'h7f80_0000,
      32'hff80_0000,
      32'h7fc0_0000,
      32'h7f80_0001,
      32'hffc1_2345,
      32'h3f80_0000,
      32'hbf80_0000,
      32'h3f80_0001,
      32'h3fff_ffff,
      32'h3380_0000,
      32'h3400_0000,
      32'h1f80_0000,
      32'h2000_0000,
      32'h5f80_0000,
      32'h3f00_0000,
      32'h0100_0000,
      32'h3fb5_04f3
  };

  function automatic fp32_t random_value(int unsigned kind);
    fp32_t value;
    value = $urandom();
    case (kind % 8)
      0: value[30:23] = 8'd127 + 8'($urandom_range(0, 8)) - 8'd4;
      1: value[30:23] = 8'($urandom_range(0, 3));
      2: value[30:23] = 8'($urandom_range(250, 255));
      3: value = specials[$urandom_range(0, specials.size()-1)];
      default: ;
    endcase
    return value;
  endfunction

  // b near a: same or close exponent for cancellation, a half-ulp addend for
  // ties, or a factor that takes the product to the overflow or subnormal range
  function automatic fp32_t partner(fp32_t first, int unsigned kind);
    fp32_t value;
    int exponent;
    value = $urandom();
    case (kind % 8)
      0: value[30:23] = first[30:23];
      1: begin
        value = first ^ 32'(1 << $urandom_range(0, 3));
        value[31] = ~first[31];
      end
      2: begin
        // exactly half an ulp of first, or a hair more or less
        value[30:23] = (first[30:23] > 8'd24) ? first[30:23] - 8'd24 : 8'd1;
        value[22:0]  = ($urandom_range(0, 1) == 0) ? 23'd0 : 23'($urandom_range(0, 1));
      end
      3: value[30:23] = first[30:23] - 8'($urandom_range(0, 30));
      4: value[30:23] = 8'd254 - first[30:23] + 8'($urandom_range(0, 4));
      5: begin
        exponent = 127 - int'(first[30:23]) - $urandom_range(0, 26) + 1;
        value[30:23] = 8'((exponent < 0) ? 0 : (exponent > 254) ? 254 : exponent);
      end
      6: value[30:23] = 8'($urandom_range(0, 2));
      default: value = random_value($urandom());
    endcase
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // CHECK
  // ---------------------------------------------------------------------------
  fp32_t in_a[$], in_b[$];
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned tie_cases = 0;
  int unsigned overflow_cases = 0;
  int unsigned flush_cases = 0;
  int unsigned nan_cases = 0;
  int unsigned subnormal_products = 0;
  int unsigned subnormal_sums = 0;

  task automatic compare(string operation, fp32_t first, fp32_t second, fp32_t got,
                         fp32_t expected);
    if (got !== expected) begin
      errors++;
      if (errors < 20)
        $error("%s %h, %h: got %h expected %h", operation, first, second, got, expected);
    end
    checked++;
  endtask

  task automatic check_pipe();
    fp32_t expected_product;
    int unsigned count;
    count = in_a.size();
    if (count >= 2) begin
      compare("add", in_a[count-2], in_b[count-2], sum, ref_fp32_add(in_a[count-2], in_b[count-2]));
      compare("add gradual", in_a[count-2], in_b[count-2], sum_gradual,
              ref_fp32_add_gradual(in_a[count-2], in_b[count-2]));
      compare("mul two stages", in_a[count-2], in_b[count-2], product_late,
              ref_fp32_mul(in_a[count-2], in_b[count-2]));
      compare("mul gradual two stages", in_a[count-2], in_b[count-2], product_gradual_late,
              ref_fp32_mul_gradual(in_a[count-2], in_b[count-2]));
      compare("mul subnormal results two stages", in_a[count-2], in_b[count-2],
              product_results_late, ref_fp32_mul_results(in_a[count-2], in_b[count-2]));
      if (sum_gradual[30:23] == 8'd0 && sum_gradual[22:0] != '0) subnormal_sums++;
    end
    if (count >= 1) begin
      expected_product = ref_fp32_mul(in_a[count-1], in_b[count-1]);
      compare("mul", in_a[count-1], in_b[count-1], product, expected_product);
      compare("mul gradual", in_a[count-1], in_b[count-1], product_gradual,
              ref_fp32_mul_gradual(in_a[count-1], in_b[count-1]));
      compare("mul subnormal results", in_a[count-1], in_b[count-1], product_results,
              ref_fp32_mul_results(in_a[count-1], in_b[count-1]));
      if (expected_product[30:23] == 8'hff && expected_product[22:0] == '0) overflow_cases++;
      if (expected_product[30:0] == '0 && in_a[count-1][30:23] != 0 && in_b[count-1][30:23] != 0)
        flush_cases++;
      if (expected_product == Fp32QuietNan) nan_cases++;
      if (product_gradual[30:23] == 8'd0 && product_gradual[22:0] != '0) subnormal_products++;
    end
    if (count > 4) begin
      void'(in_a.pop_front());
      void'(in_b.pop_front());
    end
  endtask

  task automatic apply(fp32_t first, fp32_t second, logic enable);
    a  <= first;
    b  <= second;
    en <= enable;
    @(posedge clk);
    if (enable) begin
      in_a.push_back(first);
      in_b.push_back(second);
    end
    #0.1;
    if (enable) check_pipe();
  endtask

  // directed rounding ties for the adder (value, addend, expected)
  task automatic directed();
    fp32_t cases[$][3] = '{
        '{32'h3f80_0000, 32'h3380_0000, 32'h3f80_0000},  // 1 + half ulp, even stays
        '{32'h3f80_0001, 32'h3380_0000, 32'h3f80_0002},  // odd rounds up
        '{32'h3f80_0000, 32'h3380_0001, 32'h3f80_0001},  // above half
        '{32'h7f7f_ffff, 32'h7300_0000, 32'h7f80_0000},  // max + half ulp overflows
        '{32'h7f7f_ffff, 32'h72ff_ffff, 32'h7f7f_ffff},  // just below, stays
        '{32'h0080_0001, 32'h8080_0000, 32'h0000_0000},  // tiny difference flushes
        '{32'h3f80_0000, 32'hbf80_0000, 32'h0000_0000},  // x - x is +0
        '{32'h8000_0000, 32'h8000_0000, 32'h8000_0000},  // -0 + -0
        '{32'h8000_0001, 32'h8000_0000, 32'h8000_0000},  // flushed -subnormal
        '{32'h7f80_0000, 32'hff80_0000, 32'h7fc0_0000}  // inf - inf
    };
    // subnormal operands and results under gradual underflow (value, operand, sum, product)
    fp32_t gradual_cases[$][4] = '{
        '{32'h0080_0001, 32'h8080_0000, 32'h0000_0001, 32'h8000_0000},
        '{32'h0000_0001, 32'h007f_ffff, 32'h0080_0000, 32'h0000_0000},
        '{32'h8000_0001, 32'h0000_0001, 32'h0000_0000, 32'h8000_0000},
        '{32'h007f_ffff, 32'h007f_ffff, 32'h00ff_fffe, 32'h0000_0000},
        '{32'h0080_0000, 32'h3f00_0000, 32'h3f00_0000, 32'h0040_0000},  // exact half
        '{32'h0000_0001, 32'h3f00_0000, 32'h3f00_0000, 32'h0000_0000},  // tie, even stays
        '{32'h0000_0003, 32'h3f00_0000, 32'h3f00_0000, 32'h0000_0002},  // tie, odd rounds up
        '{32'h0000_0001, 32'h4b00_0000, 32'h4b00_0000, 32'h0080_0000},  // subnormal to normal
        '{32'h3f7f_ffff, 32'h0080_0000, 32'h3f7f_ffff, 32'h0080_0000},  // rounds up to normal
        '{32'h0c00_0000, 32'h0c00_0000, 32'h0c80_0000, 32'h0000_0000},  // 2^-103 squared
        '{32'h1a00_0000, 32'h2500_0000, 32'h2500_0002, 32'h0020_0000}  // 2^-75 x 2^-53
    };
    foreach (cases[index]) begin
      if (ref_fp32_add(cases[index][0], cases[index][1]) != cases[index][2])
        $fatal(1, "reference disagrees with directed case %0d", index);
      apply(cases[index][0], cases[index][1], 1'b1);
      tie_cases++;
    end
    foreach (gradual_cases[index]) begin
      if (ref_fp32_add_gradual(gradual_cases[index][0], gradual_cases[index][1]) !=
              gradual_cases[index][2] ||
          ref_fp32_mul_gradual(gradual_cases[index][0], gradual_cases[index][1]) !=
              gradual_cases[index][3])
        $fatal(1, "reference disagrees with gradual case %0d", index);
      apply(gradual_cases[index][0], gradual_cases[index][1], 1'b1);
      tie_cases++;
    end
    apply('0, '0, 1'b1);
    apply('0, '0, 1'b1);
  endtask

  initial begin
    en = 1'b0;
    a  = '0;
    b  = '0;
    repeat (2) @(posedge clk);

    // sanity on the reference itself
    if (ref_fp32_add(
            32'h3f80_0000, 32'h3380_0000
        ) != 32'h3f80_0000 || ref_fp32_mul(
            32'h3f80_0800, 32'h3f80_0800
        ) != 32'h3f80_1000)
      $fatal(1, "reference model broken");

    directed();
    foreach (specials[first])
    foreach (specials[second]) apply(specials[first], specials[second], 1'b1);

    for (int unsigned pair = 0; pair < RandomPairs; pair++) begin
      fp32_t first;
      first = random_value($urandom());
      apply(first, partner(first, $urandom()), $urandom_range(0, 9) != 0);
    end

    $display("fp32_arith: %0d checks, %0d directed, %0d overflows, %0d flushed products, %0d NaN",
             checked, tie_cases, overflow_cases, flush_cases, nan_cases);
    $display("fp32_arith: %0d subnormal products and %0d subnormal sums under gradual underflow",
             subnormal_products, subnormal_sums);
    if (errors == 0 && checked > RandomPairs / 2) $display("TEST PASSED");
    else $error("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
