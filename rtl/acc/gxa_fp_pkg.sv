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

endpackage
