package gxa_fp32_real_pkg;

  // Under Verilator 5.052 $bitstoshortreal and $shortrealtobits act as their
  // 64-bit forms, so the testbenches convert through these functions instead.

  function automatic real fp32_bits_to_real(logic [31:0] bits);
    real magnitude;
    if (bits[30:23] == 8'd0) begin
      magnitude = real'(bits[22:0]) * 2.0 ** -149;
      return bits[31] ? -magnitude : magnitude;
    end
    if (bits[30:23] == 8'hff) return $bitstoreal({bits[31], 11'h7ff, bits[22:0], 29'd0});
    return $bitstoreal({bits[31], {3'd0, bits[30:23]} + 11'd896, bits[22:0], 29'd0});
  endfunction

  // rounds to nearest even, with subnormal results kept
  function automatic logic [31:0] real_to_fp32_bits(real value);
    logic [63:0] wide;
    logic [63:0] mantissa;
    logic [63:0] kept;
    int exponent;
    int shift;
    logic round_bit;
    logic sticky;
    wide = $realtobits(value);
    if (wide[62:52] == 11'h7ff) begin
      if (wide[51:0] == '0) return {wide[63], 8'hff, 23'd0};
      return {wide[63], 8'hff, 1'b1, wide[50:29]};
    end
    if (wide[62:52] == 11'd0) return {wide[63], 31'd0};
    exponent = int'(wide[62:52]) - 1023;
    if (exponent > 127) return {wide[63], 8'hff, 23'd0};
    mantissa = {11'd0, 1'b1, wide[51:0]};
    shift = (exponent < -126) ? 29 - 126 - exponent : 29;
    if (shift > 54) return {wide[63], 31'd0};
    kept = mantissa >> shift;
    round_bit = mantissa[shift-1];
    sticky = (mantissa & ((64'd1 << (shift - 1)) - 64'd1)) != '0;
    kept = kept + 64'(round_bit && (sticky || kept[0]));

    // A subnormal has no hidden bit, and a carry out of the mantissa moves
    // into the exponent field by itself.
    if (exponent < -126) return {wide[63], 31'(kept)};
    return {wide[63], 31'(64'(exponent + 126) << 23) + 31'(kept)};
  endfunction

endpackage
