// FP32 multiply in two stages, round to nearest even, subnormals flushed to zero.
module gxa_score_fmul
  import gxa_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t product
);

  // UNPACK AND MULTIPLY
  logic a_zero, b_zero, a_inf, b_inf, a_nan, b_nan;
  logic [23:0] a_mant, b_mant;

  always_comb begin
    a_zero = a[30:23] == 8'd0;
    b_zero = b[30:23] == 8'd0;
    a_inf  = a[30:23] == 8'hff && a[22:0] == '0;
    b_inf  = b[30:23] == 8'hff && b[22:0] == '0;
    a_nan  = a[30:23] == 8'hff && a[22:0] != '0;
    b_nan  = b[30:23] == 8'hff && b[22:0] != '0;
    a_mant = {1'b1, a[22:0]};
    b_mant = {1'b1, b[22:0]};
  end

  logic        s1_sign;
  logic [47:0] s1_mant;
  logic [ 9:0] s1_exp;  // signed, biased once
  logic        s1_nan;
  logic        s1_inf;
  logic        s1_zero;

  always_ff @(posedge clk) begin
    if (en) begin
      s1_sign <= a[31] ^ b[31];
      s1_mant <= a_mant * b_mant;
      s1_exp  <= 10'({2'b00, a[30:23]}) + 10'({2'b00, b[30:23]}) - 10'd127;
      s1_nan  <= a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
      s1_inf  <= a_inf || b_inf;
      s1_zero <= a_zero || b_zero;
    end
  end

  // NORMALIZE AND ROUND
  logic [22:0] fraction;
  logic guard, sticky, round_up;
  logic [23:0] rounded;
  logic [9:0] exp_final;
  fp32_t result;

  always_comb begin
    if (s1_mant[47]) begin
      fraction = s1_mant[46:24];
      guard = s1_mant[23];
      sticky = |s1_mant[22:0];
      exp_final = s1_exp + 10'd1;
    end else begin
      fraction = s1_mant[45:23];
      guard = s1_mant[22];
      sticky = |s1_mant[21:0];
      exp_final = s1_exp;
    end
    round_up = guard && (sticky || fraction[0]);
    rounded  = {1'b0, fraction} + 24'(round_up);
    if (rounded[23]) exp_final = exp_final + 10'd1;

    if (s1_nan) result = Fp32QuietNan;
    else if (s1_inf) result = {s1_sign, 8'hff, 23'd0};
    else if (s1_zero || $signed(exp_final) <= 0) result = {s1_sign, 31'd0};
    else if ($signed(exp_final) >= 255) result = {s1_sign, 8'hff, 23'd0};
    else result = {s1_sign, exp_final[7:0], rounded[22:0]};
  end

  always_ff @(posedge clk) begin
    if (en) product <= result;
  end

endmodule
