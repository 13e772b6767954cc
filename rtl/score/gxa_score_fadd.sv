// FP32 add in three stages, round to nearest even, subnormals flushed to zero.
module gxa_score_fadd
  import gxa_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t sum
);

  localparam int unsigned AlignW = 27;  // hidden bit, 23 fraction bits, guard, round, sticky

  // CLASSIFY AND ALIGN
  logic a_zero, b_zero, a_inf, b_inf, a_nan, b_nan;
  logic swap;
  fp32_t larger, smaller;
  logic [7:0] exp_diff;
  logic [AlignW-1:0] small_full;
  logic [AlignW-1:0] small_aligned;
  logic shifted_out;
  fp32_t special;
  logic special_valid;

  always_comb begin
    a_zero = a[30:23] == 8'd0;
    b_zero = b[30:23] == 8'd0;
    a_inf = a[30:23] == 8'hff && a[22:0] == '0;
    b_inf = b[30:23] == 8'hff && b[22:0] == '0;
    a_nan = a[30:23] == 8'hff && a[22:0] != '0;
    b_nan = b[30:23] == 8'hff && b[22:0] != '0;

    swap = b[30:0] > a[30:0];
    larger = swap ? b : a;
    smaller = swap ? a : b;
    exp_diff = larger[30:23] - smaller[30:23];
    small_full = (smaller[30:23] == 8'd0) ? '0 : {1'b1, smaller[22:0], 3'b000};
    shifted_out = 1'b0;
    if (exp_diff >= 8'(AlignW)) begin
      small_aligned = AlignW'(small_full != '0);  // sticky only
    end else begin
      small_aligned = small_full >> exp_diff;
      shifted_out = |(small_full & ~({AlignW{1'b1}} << exp_diff));
      small_aligned[0] = small_aligned[0] | shifted_out;
    end

    special_valid = 1'b1;
    if (a_nan || b_nan || (a_inf && b_inf && (a[31] != b[31]))) special = Fp32QuietNan;
    else if (a_inf) special = a;
    else if (b_inf) special = b;
    else if (a_zero && b_zero) special = {a[31] & b[31], 31'd0};
    else if (a_zero) special = b;
    else if (b_zero) special = a;
    else begin
      special = '0;
      special_valid = 1'b0;
    end
  end

  logic               s1_sign;
  logic               s1_subtract;
  logic  [       7:0] s1_exp;
  logic  [AlignW-1:0] s1_big;
  logic  [AlignW-1:0] s1_small;
  logic               s1_special_valid;
  fp32_t              s1_special;

  always_ff @(posedge clk) begin
    if (en) begin
      s1_sign <= larger[31];
      s1_subtract <= larger[31] ^ smaller[31];
      s1_exp <= larger[30:23];
      s1_big <= {1'b1, larger[22:0], 3'b000};
      s1_small <= small_aligned;
      s1_special_valid <= special_valid;
      s1_special <= special;
    end
  end

  // ADD AND COUNT LEADING ZEROS
  logic [AlignW:0] raw_sum;
  logic [4:0] lead_zeros;

  always_comb begin
    raw_sum = s1_subtract ? ({1'b0, s1_big} - {1'b0, s1_small}) : ({1'b0, s1_big} + {1'b0, s1_small});
    lead_zeros = 5'd0;
    for (int bit_index = 0; bit_index < AlignW; bit_index++) begin
      if (raw_sum[bit_index]) lead_zeros = 5'(AlignW - 1 - bit_index);
    end
  end

  logic             s2_sign;
  logic  [     7:0] s2_exp;
  logic  [AlignW:0] s2_sum;
  logic  [     4:0] s2_lead_zeros;
  logic             s2_special_valid;
  fp32_t            s2_special;

  always_ff @(posedge clk) begin
    if (en) begin
      s2_sign <= s1_sign;
      s2_exp <= s1_exp;
      s2_sum <= raw_sum;
      s2_lead_zeros <= lead_zeros;
      s2_special_valid <= s1_special_valid;
      s2_special <= s1_special;
    end
  end

  // NORMALIZE AND ROUND
  logic [AlignW-1:0] normalized;
  logic [9:0] exp_final;
  logic guard, sticky, round_up;
  logic [23:0] rounded;
  fp32_t result;

  always_comb begin
    if (s2_sum[AlignW]) begin
      normalized = s2_sum[AlignW:1];
      normalized[0] = s2_sum[1] | s2_sum[0];
      exp_final = 10'(s2_exp) + 10'd1;
    end else begin
      normalized = s2_sum[AlignW-1:0] << s2_lead_zeros;
      exp_final  = 10'(s2_exp) - 10'(s2_lead_zeros);
    end
    guard = normalized[2];
    sticky = |normalized[1:0];
    round_up = guard && (sticky || normalized[3]);
    rounded = {1'b0, normalized[AlignW-2:3]} + 24'(round_up);
    if (rounded[23]) exp_final = exp_final + 10'd1;

    if (s2_special_valid) result = s2_special;
    else if (!normalized[AlignW-1]) result = '0;  // exact cancellation
    else if ($signed(exp_final) <= 0) result = {s2_sign, 31'd0};
    else if ($signed(exp_final) >= 255) result = {s2_sign, 8'hff, 23'd0};
    else result = {s2_sign, exp_final[7:0], rounded[22:0]};
  end

  always_ff @(posedge clk) begin
    if (en) sum <= result;
  end

endmodule
