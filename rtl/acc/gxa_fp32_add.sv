// FP32 adder in two stages, round to nearest even, subnormals flushed to zero or kept.
module gxa_fp32_add
  import gxa_pkg::*;
#(
    parameter bit Subnormals = 1'b0  // 1 keeps subnormal operands and results
) (
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t sum
);

  localparam int unsigned MantW = 24;
  localparam int unsigned WideW = MantW + 3;  // guard, round and sticky below the mantissa

  // ---------------------------------------------------------------------------
  // STAGE 1: ALIGN AND ADD
  // ---------------------------------------------------------------------------
  logic a_zero, b_zero, a_inf, b_inf, a_nan, b_nan;
  logic [7:0] a_exp, b_exp;
  logic [MantW-1:0] a_mant, b_mant;

  always_comb begin
    a_exp  = a[30:23];
    b_exp  = b[30:23];
    a_zero = a_exp == 8'd0;
    b_zero = b_exp == 8'd0;
    a_inf  = a_exp == 8'hff && a[22:0] == '0;
    b_inf  = b_exp == 8'hff && b[22:0] == '0;
    a_nan  = a_exp == 8'hff && a[22:0] != '0;
    b_nan  = b_exp == 8'hff && b[22:0] != '0;
    a_mant = {!a_zero, a[22:0] & {23{Subnormals || !a_zero}}};
    b_mant = {!b_zero, b[22:0] & {23{Subnormals || !b_zero}}};
  end

  // larger magnitude first
  logic swap;
  logic big_sign, small_sign;
  logic [7:0] big_exp;
  logic big_zero;
  logic [MantW-1:0] big_mant, small_mant;

  always_comb begin
    swap       = {b_exp, b_mant} > {a_exp, a_mant};
    big_sign   = swap ? b[31] : a[31];
    small_sign = swap ? a[31] : b[31];
    big_exp    = swap ? b_exp : a_exp;
    big_zero   = swap ? b_zero : a_zero;
    big_mant   = swap ? b_mant : a_mant;
    small_mant = swap ? a_mant : b_mant;
  end

  // Both exponent differences are formed beside the magnitude compare, so the
  // alignment shift waits on the swap alone. A subnormal counts at exponent 1,
  // so against a normal operand the difference of the fields is one too large.
  logic [7:0] diff_ab, diff_ba, exp_diff;
  logic [WideW-1:0] small_wide, small_shifted, shifted_out_mask;
  logic small_sticky;
  logic subtract;
  logic [WideW:0] raw_sum;

  always_comb begin
    diff_ab  = a_exp - b_exp - 8'(Subnormals && b_zero && !a_zero);
    diff_ba  = b_exp - a_exp - 8'(Subnormals && a_zero && !b_zero);
    exp_diff = swap ? diff_ba : diff_ab;
    small_wide = {small_mant, 3'b000};
    shifted_out_mask = ~({WideW{1'b1}} << exp_diff);
    if (exp_diff >= 8'(WideW)) begin
      small_shifted = '0;
      small_sticky  = small_mant != '0;
    end else begin
      small_shifted = small_wide >> exp_diff;
      small_sticky  = (small_wide & shifted_out_mask) != '0;
    end
    small_shifted[0] = small_shifted[0] | small_sticky;

    subtract = big_sign != small_sign;
    if (subtract) raw_sum = {1'b0, big_mant, 3'b000} - {1'b0, small_shifted};
    else raw_sum = {1'b0, big_mant, 3'b000} + {1'b0, small_shifted};
  end

  // specials decided here, applied after rounding
  logic result_nan, result_inf, inf_sign;

  always_comb begin
    result_nan = a_nan || b_nan || (a_inf && b_inf && a[31] != b[31]);
    result_inf = a_inf || b_inf;
    inf_sign   = a_inf ? a[31] : b[31];
  end

  logic s1_nan, s1_inf, s1_sign, s1_zero_sign;
  logic [7:0] s1_exp;
  logic [WideW:0] s1_sum;

  always_ff @(posedge clk) begin
    if (en) begin
      s1_nan <= result_nan;
      s1_inf <= result_inf;
      s1_sign <= result_inf ? inf_sign : big_sign;
      // an exact zero is +0 unless both operands were -0
      s1_zero_sign <= a[31] && b[31];
      s1_exp <= {big_exp[7:1], big_exp[0] || (Subnormals && big_zero)};
      s1_sum <= raw_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: NORMALIZE AND ROUND
  // ---------------------------------------------------------------------------
  logic [WideW-1:0] lead_search;
  logic [$clog2(WideW+1)-1:0] lead_zeros;

  // A sum below the smallest normal stops normalizing at exponent 1. The bit
  // set here caps the count without a compare after it.
  always_comb begin
    lead_search = s1_sum[WideW-1:0];
    if (Subnormals) begin
      for (int bit_index = 0; bit_index < WideW; bit_index++) begin
        if (32'(s1_exp) == WideW - bit_index) lead_search[bit_index] = 1'b1;
      end
    end

    lead_zeros = '0;
    for (int bit_index = 0; bit_index < WideW; bit_index++) begin
      if (lead_search[bit_index]) lead_zeros = ($clog2(WideW + 1))'(WideW - 1 - bit_index);
    end
  end

  logic [WideW-1:0] norm;
  logic signed [9:0] norm_exp;
  logic guard, sticky, round_up;
  logic [MantW:0] rounded;
  logic signed [9:0] final_exp;
  fp32_t result;

  always_comb begin
    if (s1_sum[WideW]) begin
      norm = {s1_sum[WideW:2], s1_sum[1] | s1_sum[0]};
      norm_exp = 10'(s1_exp) + 10'sd1;
    end else begin
      norm = s1_sum[WideW-1:0] << lead_zeros;
      norm_exp = 10'(s1_exp) - 10'(lead_zeros);
    end

    guard = norm[2];
    sticky = norm[1] | norm[0];
    round_up = guard && (sticky || norm[3]);
    rounded = {1'b0, norm[WideW-1:3]} + (MantW + 1)'(round_up);
    final_exp = rounded[MantW] ? norm_exp + 10'sd1 : norm_exp;

    if (s1_nan) result = Fp32QuietNan;
    else if (s1_inf) result = {s1_sign, 8'hff, 23'd0};
    else if (s1_sum == '0) result = {s1_zero_sign, 31'd0};
    else if (final_exp >= 10'sd255) result = {s1_sign, 8'hff, 23'd0};
    else if (final_exp <= 10'sd0) result = {s1_sign, 31'd0};
    else if (Subnormals && !norm[WideW-1]) result = {s1_sign, 7'd0, rounded[MantW-1:0]};
    else if (rounded[MantW]) result = {s1_sign, final_exp[7:0], rounded[MantW-1:1]};
    else result = {s1_sign, final_exp[7:0], rounded[MantW-2:0]};
  end

  always_ff @(posedge clk) begin
    if (en) sum <= result;
  end

endmodule
