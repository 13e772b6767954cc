// FP32 multiplier in one stage, round to nearest even, subnormals flushed to zero.
module gxa_fp32_mul
  import gxa_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t product
);

  localparam int unsigned MantW = 24;

  // ---------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------
  logic a_zero, b_zero, a_inf, b_inf, a_nan, b_nan;
  logic [MantW-1:0] a_mant, b_mant;
  logic sign;

  always_comb begin
    a_zero = a[30:23] == 8'd0;
    b_zero = b[30:23] == 8'd0;
    a_inf  = a[30:23] == 8'hff && a[22:0] == '0;
    b_inf  = b[30:23] == 8'hff && b[22:0] == '0;
    a_nan  = a[30:23] == 8'hff && a[22:0] != '0;
    b_nan  = b[30:23] == 8'hff && b[22:0] != '0;
    a_mant = {1'b1, a[22:0]};
    b_mant = {1'b1, b[22:0]};
    sign   = a[31] ^ b[31];
  end

  // ---------------------------------------------------------------------------
  // MULTIPLY, NORMALIZE AND ROUND
  // ---------------------------------------------------------------------------
  logic [2*MantW-1:0] full;
  logic [  MantW-1:0] mant;
  logic guard, sticky, round_up;
  logic [MantW:0] rounded;
  logic signed [10:0] exp_sum, final_exp;
  fp32_t result;

  always_comb begin
    full = a_mant * b_mant;
    exp_sum = 11'(a[30:23]) + 11'(b[30:23]) - 11'sd127;
    if (full[2*MantW-1]) begin
      mant = full[2*MantW-1:MantW];
      guard = full[MantW-1];
      sticky = full[MantW-2:0] != '0;
      exp_sum = exp_sum + 11'sd1;
    end else begin
      mant   = full[2*MantW-2:MantW-1];
      guard  = full[MantW-2];
      sticky = full[MantW-3:0] != '0;
    end

    round_up  = guard && (sticky || mant[0]);
    rounded   = {1'b0, mant} + (MantW + 1)'(round_up);
    final_exp = rounded[MantW] ? exp_sum + 11'sd1 : exp_sum;

    if (a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero)) result = Fp32QuietNan;
    else if (a_inf || b_inf) result = {sign, 8'hff, 23'd0};
    else if (a_zero || b_zero) result = {sign, 31'd0};
    else if (final_exp >= 11'sd255) result = {sign, 8'hff, 23'd0};
    // tiny after rounding at unbounded exponent range
    else if (final_exp <= 11'sd0) result = {sign, 31'd0};
    else if (rounded[MantW]) result = {sign, final_exp[7:0], rounded[MantW-1:1]};
    else result = {sign, final_exp[7:0], rounded[MantW-2:0]};
  end

  always_ff @(posedge clk) begin
    if (en) product <= result;
  end

endmodule
