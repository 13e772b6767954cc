// FP32 multiplier in one or two stages, round to nearest even, subnormals flushed to zero or kept.
module gxa_fp32_mul
  import gxa_pkg::*;
#(
    parameter int unsigned Stages = 1,  // 2 registers the mantissa product before rounding
    parameter bit Subnormals = 1'b0,  // 1 keeps subnormal results
    parameter bit SubnormalOperands = Subnormals  // 0 flushes subnormal operands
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

  if (SubnormalOperands && !Subnormals) begin : g_bad_subnormals
    $error("gxa_fp32_mul: SubnormalOperands needs Subnormals");
  end

  // ---------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------
  logic a_zero, b_zero, a_inf, b_inf, a_nan, b_nan;
  logic [MantW-1:0] a_mant, b_mant;
  logic [7:0] a_exp, b_exp;
  logic sign;

  always_comb begin
    a_zero = a[30:23] == 8'd0 && (!SubnormalOperands || a[22:0] == '0);
    b_zero = b[30:23] == 8'd0 && (!SubnormalOperands || b[22:0] == '0);
    a_inf  = a[30:23] == 8'hff && a[22:0] == '0;
    b_inf  = b[30:23] == 8'hff && b[22:0] == '0;
    a_nan  = a[30:23] == 8'hff && a[22:0] != '0;
    b_nan  = b[30:23] == 8'hff && b[22:0] != '0;
    a_mant = {!SubnormalOperands || a[30:23] != 8'd0, a[22:0]};
    b_mant = {!SubnormalOperands || b[30:23] != 8'd0, b[22:0]};
    // a subnormal counts at exponent 1
    a_exp  = {a[30:24], a[23] || (SubnormalOperands && a[30:23] == 8'd0)};
    b_exp  = {b[30:24], b[23] || (SubnormalOperands && b[30:23] == 8'd0)};
    sign   = a[31] ^ b[31];
  end

  // ---------------------------------------------------------------------------
  // EXPONENT OPTIONS AND SPECIAL CASES
  // ---------------------------------------------------------------------------
  // The final exponent is the base plus the normalization step and the
  // rounding carry. Its values and their range checks are ready before the
  // product, so the late bits only choose among them.
  logic signed [10:0] exp_base;
  logic signed [10:0] exp_norm;  // exponent once the product has its leading one at bit 46
  logic signed [10:0] exp_option[4];
  logic [3:0] overflow, underflow;
  logic tiny;  // below the smallest normal before rounding
  logic shift_left;
  logic [5:0] shift_amount;
  logic special;
  fp32_t special_value;

  function automatic logic [4:0] lead_zeros(logic [MantW-1:0] mant);
    lead_zeros = '0;
    for (int bit_index = 0; bit_index < MantW; bit_index++) begin
      if (mant[bit_index]) lead_zeros = 5'(MantW - 1 - bit_index);
    end
  endfunction

  // A subnormal operand moves the leading one of the product down by its
  // leading zeros. A tiny result is aligned to exponent 1 instead, which
  // depends on the exponents alone.
  always_comb begin
    logic [5:0] mant_shift;
    exp_base = 11'(a_exp) + 11'(b_exp) - 11'sd127;
    mant_shift = SubnormalOperands ? 6'(lead_zeros(a_mant)) + 6'(lead_zeros(b_mant)) : 6'd0;
    exp_norm = exp_base - 11'(mant_shift);
    tiny = Subnormals && exp_norm <= 11'sd0;
    if (!tiny) begin
      shift_left = 1'b1;
      shift_amount = mant_shift;
    end else if (SubnormalOperands && exp_base >= 11'sd1) begin
      shift_left = 1'b1;
      shift_amount = 6'(exp_base - 11'sd1);
    end else begin
      shift_left = 1'b0;
      shift_amount = (exp_base < -11'sd62) ? 6'd63 : 6'(11'sd1 - exp_base);
    end

    for (int offset = 0; offset < 4; offset++) begin
      exp_option[offset] = exp_norm + 11'(offset);
      overflow[offset]   = exp_option[offset] >= 11'sd255;
      // tiny after rounding at unbounded exponent range
      underflow[offset]  = !Subnormals && exp_option[offset] <= 11'sd0;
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
  logic tiny_q, shift_left_q;
  logic [5:0] shift_amount_q;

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
        tiny_q <= tiny;
        shift_left_q <= shift_left;
        shift_amount_q <= shift_amount;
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
      tiny_q = tiny;
      shift_left_q = shift_left;
      shift_amount_q = shift_amount;
      for (int offset = 0; offset < 4; offset++) exp_field_q[offset] = exp_option[offset][7:0];
    end
  end

  // ---------------------------------------------------------------------------
  // ALIGN
  // ---------------------------------------------------------------------------
  logic [2*MantW-1:0] aligned;
  logic lost;  // nonzero bits shifted out below

  if (Subnormals) begin : g_align
    always_comb begin
      if (shift_left_q) begin
        aligned = SubnormalOperands ? full_q << shift_amount_q : full_q;
        lost = 1'b0;
      end else begin
        aligned = full_q >> shift_amount_q;
        lost = (full_q & ~({(2 * MantW) {1'b1}} << shift_amount_q)) != '0;
      end
    end
  end else begin : g_no_align
    logic unused_shift;
    assign aligned = full_q;
    assign lost = 1'b0;
    assign unused_shift = ^{tiny_q, shift_left_q, shift_amount_q};
  end

  // ---------------------------------------------------------------------------
  // NORMALIZE AND ROUND
  // ---------------------------------------------------------------------------
  logic [MantW-1:0] mant;
  logic guard, sticky, round_up, carry;
  logic [MantW-2:0] fraction;
  logic [MantW:0] tiny_rounded;
  logic [1:0] step;
  fp32_t result;

  always_comb begin
    if (aligned[2*MantW-1]) begin
      mant = aligned[2*MantW-1:MantW];
      guard = aligned[MantW-1];
      sticky = aligned[MantW-2:0] != '0 || lost;
    end else begin
      mant   = aligned[2*MantW-2:MantW-1];
      guard  = aligned[MantW-2];
      sticky = aligned[MantW-3:0] != '0 || lost;
    end

    // A carry out of the rounding leaves a fraction of zero, as does the wrap
    // of the 23-bit sum, so the fraction needs no shift.
    round_up = guard && (sticky || mant[0]);
    carry = round_up && (&mant);
    fraction = mant[MantW-2:0] + (MantW - 1)'(round_up);
    step = 2'(aligned[2*MantW-1]) + 2'(carry);

    // A tiny product sits at exponent 1 with its hidden bit clear, so its
    // rounding carries into the exponent field directly.
    tiny_rounded = {1'b0, mant} + (MantW + 1)'(round_up);

    if (special_q) result = special_value_q;
    else if (overflow_q[step]) result = {sign_q, 8'hff, 23'd0};
    else if (underflow_q[step]) result = {sign_q, 31'd0};
    else if (tiny_q) result = {sign_q, 6'd0, tiny_rounded};
    else result = {sign_q, exp_field_q[step], fraction};
  end

  always_ff @(posedge clk) begin
    if (en) product <= result;
  end

endmodule
