// FP32 multiplier in one or two stages, round to nearest even, subnormals flushed to zero.
module gxa_fp32_mul
  import gxa_pkg::*;
#(
    parameter int unsigned Stages = 1  // 2 registers the mantissa product before rounding
) (
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t product
);

  localparam int unsigned MantW = 24;

  if (Stages != 1 && Stages != 2) begin : g_bad_stages
    $error("gxa_fp32_mul: Stages must be 1 or 2");
  end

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
  // EXPONENT OPTIONS AND SPECIAL CASES
  // ---------------------------------------------------------------------------
  // The final exponent is the base plus the normalization step and the
  // rounding carry. Its values and their range checks are ready before the
  // product, so the late bits only choose among them.
  logic signed [10:0] exp_base;
  logic signed [10:0] exp_option[4];
  logic [3:0] overflow, underflow;
  logic special;
  fp32_t special_value;

  always_comb begin
    exp_base = 11'(a[30:23]) + 11'(b[30:23]) - 11'sd127;
    for (int offset = 0; offset < 4; offset++) begin
      exp_option[offset] = exp_base + 11'(offset);
      overflow[offset]   = exp_option[offset] >= 11'sd255;
      // tiny after rounding at unbounded exponent range
      underflow[offset]  = exp_option[offset] <= 11'sd0;
    end

    special = 1'b1;
    if (a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero)) special_value = Fp32QuietNan;
    else if (a_inf || b_inf) special_value = {sign, 8'hff, 23'd0};
    else if (a_zero || b_zero) special_value = {sign, 31'd0};
    else begin
      special = 1'b0;
      special_value = {sign, 31'd0};
    end
  end

  // ---------------------------------------------------------------------------
  // MANTISSA PRODUCT
  // ---------------------------------------------------------------------------
  logic [2*MantW-1:0] full;
  logic [2*MantW-1:0] full_q;
  logic sign_q;
  logic special_q;
  fp32_t special_value_q;
  logic [7:0] exp_field_q[4];
  logic [3:0] overflow_q, underflow_q;

  assign full = a_mant * b_mant;

  if (Stages == 2) begin : g_product_stage
    always_ff @(posedge clk) begin
      if (en) begin
        full_q <= full;
        sign_q <= sign;
        special_q <= special;
        special_value_q <= special_value;
        overflow_q <= overflow;
        underflow_q <= underflow;
        for (int offset = 0; offset < 4; offset++) exp_field_q[offset] <= exp_option[offset][7:0];
      end
    end
  end else begin : g_product_comb
    always_comb begin
      full_q = full;
      sign_q = sign;
      special_q = special;
      special_value_q = special_value;
      overflow_q = overflow;
      underflow_q = underflow;
      for (int offset = 0; offset < 4; offset++) exp_field_q[offset] = exp_option[offset][7:0];
    end
  end

  // ---------------------------------------------------------------------------
  // NORMALIZE AND ROUND
  // ---------------------------------------------------------------------------
  logic [MantW-1:0] mant;
  logic guard, sticky, round_up, carry;
  logic [MantW-2:0] fraction;
  logic [1:0] step;
  fp32_t result;

  always_comb begin
    if (full_q[2*MantW-1]) begin
      mant = full_q[2*MantW-1:MantW];
      guard = full_q[MantW-1];
      sticky = full_q[MantW-2:0] != '0;
    end else begin
      mant   = full_q[2*MantW-2:MantW-1];
      guard  = full_q[MantW-2];
      sticky = full_q[MantW-3:0] != '0;
    end

    // A carry out of the rounding leaves a fraction of zero, as does the wrap
    // of the 23-bit sum, so the fraction needs no shift.
    round_up = guard && (sticky || mant[0]);
    carry = round_up && (&mant);
    fraction = mant[MantW-2:0] + (MantW - 1)'(round_up);
    step = 2'(full_q[2*MantW-1]) + 2'(carry);

    if (special_q) result = special_value_q;
    else if (overflow_q[step]) result = {sign_q, 8'hff, 23'd0};
    else if (underflow_q[step]) result = {sign_q, 31'd0};
    else result = {sign_q, exp_field_q[step], fraction};
  end

  always_ff @(posedge clk) begin
    if (en) product <= result;
  end

endmodule
