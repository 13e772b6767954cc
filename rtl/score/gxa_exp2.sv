// One exp2 lane: p = 2^x for FP32 x, by range reduction, a table and a quadratic.
module gxa_exp2
  import gxa_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t x,
    output fp32_t p
);

  localparam int unsigned Latency = 6;
  localparam int unsigned FracW = 24;  // fraction bits of the reduced argument
  localparam int unsigned FixedW = FracW + 8;  // |x| below 256
  localparam int unsigned TableBits = 6;
  localparam int unsigned TableW = 26;  // one integer bit, 25 fraction bits
  localparam int unsigned LowW = FracW - TableBits;
  localparam int unsigned CoefW = 27;  // coefficients scaled by 2^26
  localparam logic [CoefW-1:0] CoefLinear = 27'd46516320;  // ln 2
  localparam logic [CoefW-1:0] CoefSquare = 27'd16121328;  // (ln 2)^2 / 2
  localparam int unsigned ConstFracW = 30;  // working precision of the table build

  // ---------------------------------------------------------------------------
  // TABLE OF 2^(i/64)
  // ---------------------------------------------------------------------------
  // Built at elaboration from repeated square roots of 2 in 30-bit fixed
  // point, so no generated file is needed.
  function automatic logic [63:0] fixed_sqrt(logic [63:0] value);
    logic [63:0] target;
    logic [63:0] root;
    logic [63:0] trial;
    target = value << ConstFracW;
    root   = '0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      trial = root | (64'd1 << bit_index);
      if (trial * trial <= target) root = trial;
    end
    return root;
  endfunction

  function automatic logic [TableW-1:0] table_entry(int unsigned index);
    logic [63:0] root;
    logic [63:0] value;
    root  = 64'd2 << ConstFracW;
    value = 64'd1 << ConstFracW;
    for (int step = TableBits - 1; step >= 0; step--) begin
      root = fixed_sqrt(root);
      if (index[step]) value = (value * root) >> ConstFracW;
    end
    value = (value + (64'd1 << (ConstFracW - TableW + 1 - 1))) >> (ConstFracW - TableW + 1);
    return value[TableW-1:0];
  endfunction

  logic [TableW-1:0] table_rom[2**TableBits];

  for (genvar index = 0; index < 2 ** TableBits; index++) begin : g_table
    assign table_rom[index] = table_entry(index);
  end

  // ---------------------------------------------------------------------------
  // STAGE 1: FIXED POINT
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OutNumber,
    OutZero,
    OutInf,
    OutNan
  } out_kind_e;

  logic [FixedW-1:0] magnitude;
  out_kind_e kind;

  always_comb begin
    logic [23:0] mant;
    logic [ 7:0] exponent;
    exponent = x[30:23];
    mant = {1'b1, x[22:0]};
    magnitude = '0;
    kind = OutNumber;
    if (exponent == 8'hff && x[22:0] != '0) kind = OutNan;
    else if (exponent >= 8'd135) kind = x[31] ? OutZero : OutInf;  // |x| of 256 or more
    else if (exponent >= 8'd126) magnitude = FixedW'(mant) << (exponent - 8'd126);
    else if (exponent > 8'd102) magnitude = FixedW'(mant >> (8'd126 - exponent));
  end

  logic s1_sign;
  logic [FixedW-1:0] s1_magnitude;
  out_kind_e s1_kind;

  always_ff @(posedge clk) begin
    if (en) begin
      s1_sign <= x[31];
      s1_magnitude <= magnitude;
      s1_kind <= kind;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: RANGE REDUCTION AND TABLE
  // ---------------------------------------------------------------------------
  // x = n + f with integer n and f in [0, 1), so 2^x = 2^f x 2^n.
  logic signed [FixedW:0] reduced;
  logic signed [9:0] biased_exp;
  out_kind_e reduced_kind;

  always_comb begin
    reduced = s1_sign ? -$signed({1'b0, s1_magnitude}) : $signed({1'b0, s1_magnitude});
    biased_exp = 10'(reduced >>> FracW) + 10'sd127;
    reduced_kind = s1_kind;
    if (s1_kind == OutNumber && biased_exp <= 0) reduced_kind = OutZero;
    if (s1_kind == OutNumber && biased_exp >= 255) reduced_kind = OutInf;
  end

  logic [TableW-1:0] s2_table;
  logic [LowW-1:0] s2_low;
  logic [7:0] s2_exp;
  out_kind_e s2_kind;

  always_ff @(posedge clk) begin
    if (en) begin
      s2_table <= table_rom[reduced[FracW-1-:TableBits]];
      s2_low   <= reduced[LowW-1:0];
      s2_exp   <= biased_exp[7:0];
      s2_kind  <= reduced_kind;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES 3 AND 4: 2^low = 1 + low x (ln 2 + low x (ln 2)^2 / 2)
  // ---------------------------------------------------------------------------
  logic [CoefW+LowW-1:0] square_term;
  logic [CoefW-1:0] s3_inner;
  logic [LowW-1:0] s3_low;
  logic [TableW-1:0] s3_table;
  logic [7:0] s3_exp;
  out_kind_e s3_kind;

  assign square_term = CoefSquare * s2_low;

  always_ff @(posedge clk) begin
    if (en) begin
      s3_inner <= CoefLinear + CoefW'(square_term >> FracW);
      s3_low   <= s2_low;
      s3_table <= s2_table;
      s3_exp   <= s2_exp;
      s3_kind  <= s2_kind;
    end
  end

  logic [CoefW+LowW-1:0] linear_term;
  logic [CoefW:0] s4_poly;  // 2^low scaled by 2^26
  logic [TableW-1:0] s4_table;
  logic [7:0] s4_exp;
  out_kind_e s4_kind;

  assign linear_term = s3_inner * s3_low;

  always_ff @(posedge clk) begin
    if (en) begin
      s4_poly  <= (CoefW + 1)'(1 << (CoefW - 1)) + (CoefW + 1)'(linear_term >> FracW);
      s4_table <= s3_table;
      s4_exp   <= s3_exp;
      s4_kind  <= s3_kind;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 5: 2^f = TABLE x POLYNOMIAL
  // ---------------------------------------------------------------------------
  localparam int unsigned ProductW = TableW + CoefW + 1;  // scaled by 2^51

  logic [ProductW-1:0] s5_product;
  logic [7:0] s5_exp;
  out_kind_e s5_kind;

  always_ff @(posedge clk) begin
    if (en) begin
      s5_product <= s4_table * s4_poly;
      s5_exp <= s4_exp;
      s5_kind <= s4_kind;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 6: ROUNDING
  // ---------------------------------------------------------------------------
  localparam int unsigned OneBit = 51;

  logic [22:0] fraction;
  logic guard, sticky, round_up;
  logic [23:0] rounded;
  logic [8:0] exp_final;
  fp32_t result;

  always_comb begin
    if (s5_product[OneBit+1]) begin
      fraction = s5_product[OneBit-:23];
      guard = s5_product[OneBit-23];
      sticky = |s5_product[OneBit-24:0];
      exp_final = 9'(s5_exp) + 9'd1;
    end else begin
      fraction = s5_product[OneBit-1-:23];
      guard = s5_product[OneBit-24];
      sticky = |s5_product[OneBit-25:0];
      exp_final = 9'(s5_exp);
    end
    round_up = guard && (sticky || fraction[0]);
    rounded  = {1'b0, fraction} + 24'(round_up);
    if (rounded[23]) exp_final = exp_final + 9'd1;

    case (s5_kind)
      OutNan:  result = Fp32QuietNan;
      OutZero: result = '0;
      OutInf:  result = {1'b0, 8'hff, 23'd0};
      default: begin
        if (exp_final >= 9'd255) result = {1'b0, 8'hff, 23'd0};
        else result = {1'b0, exp_final[7:0], rounded[22:0]};
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (en) p <= result;
  end

  if (Latency != 6) begin : g_bad_latency
    $error("gxa_exp2: the pipeline has 6 stages");
  end

endmodule
