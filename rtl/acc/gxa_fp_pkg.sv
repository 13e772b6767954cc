// FP32 helpers shared by the value lanes and the accumulator fold.
package gxa_fp_pkg;
  import gxa_pkg::*;

  // Larger of two FP32 values. A NaN operand gives the quiet NaN and +0 counts
  // as larger than -0, so the result does not depend on operand order.
  function automatic fp32_t fp32_max(fp32_t left, fp32_t right);
    logic left_nan, right_nan, right_larger;
    left_nan  = left[30:23] == 8'hff && left[22:0] != '0;
    right_nan = right[30:23] == 8'hff && right[22:0] != '0;
    if (left_nan || right_nan) return Fp32QuietNan;
    if (left[31] != right[31]) right_larger = left[31];
    else if (left[31]) right_larger = right[30:0] < left[30:0];
    else right_larger = right[30:0] > left[30:0];
    return right_larger ? right : left;
  endfunction

  // value x 2^-amount, round to nearest even, with subnormal results. Zero
  // stays zero, and Inf and NaN keep their value.
  function automatic fp32_t fp32_scale_down(fp32_t value, logic [8:0] amount);
    logic [7:0] exponent;
    logic [9:0] right;  // shift that takes the significand to exponent 1
    logic [48:0] wide;
    logic [23:0] kept;
    logic round_up;
    exponent = value[30:23];
    if (exponent == 8'hff) return value;
    if (9'(exponent) > amount) return {value[31], 8'(9'(exponent) - amount), value[22:0]};

    right = 10'(amount) - 10'(exponent) + ((exponent != 8'd0) ? 10'd1 : 10'd0);
    wide = (right > 10'd25) ? '0 : {exponent != 8'd0, value[22:0], 25'd0} >> right;
    kept = wide[48:25];
    round_up = wide[24] && (wide[23:0] != '0 || kept[0]);
    return {value[31], 6'd0, {1'b0, kept} + 25'(round_up)};
  endfunction

endpackage
