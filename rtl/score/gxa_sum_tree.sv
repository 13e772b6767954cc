// Exact BF16 dot product of one query against one key row, normalized once to FP32.
module gxa_sum_tree
  import gxa_pkg::*;
#(
    parameter int unsigned Inputs = DimLanes
) (
    input  logic               clk,
    input  logic               en,
    input  bf16_t [Inputs-1:0] a,
    input  bf16_t [Inputs-1:0] b,
    input  logic  [Inputs-1:0] lane_en,  // clear forces the product to zero
    output fp32_t              sum
);

  localparam int unsigned Latency = SumTreeStages;
  localparam int unsigned WindowW = 25;  // largest product's top bit and 24 bits below it
  localparam int unsigned CarryW = $clog2(Inputs);
  localparam int unsigned MagW = WindowW + CarryW;
  localparam int unsigned SumW = MagW + 1;
  localparam int unsigned Terms = Inputs + 1;  // products and the count of negated ones
  localparam int unsigned MaxGroup = 16;  // exponents compared in the first max stage
  localparam int unsigned ExpGroups = (Inputs + MaxGroup - 1) / MaxGroup;
  localparam int unsigned ProdExpW = 9;

  function automatic int unsigned count_after(int unsigned count, int unsigned levels);
    for (int unsigned step = 0; step < levels; step++) count = 2 * (count / 3) + count % 3;
    return count;
  endfunction

  function automatic int unsigned levels_to_two(int unsigned count);
    int unsigned levels = 0;
    while (count > 2) begin
      count = 2 * (count / 3) + count % 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned CsaLevels = levels_to_two(Terms);
  localparam int unsigned CsaLevelsFirst = (CsaLevels + 1) / 2;
  localparam int unsigned CsaMid = count_after(Terms, CsaLevelsFirst);

  // ---------------------------------------------------------------------------
  // STAGE 1: PRODUCTS
  // ---------------------------------------------------------------------------
  logic [Inputs-1:0] s1_sign;
  logic [ProdExpW-1:0] s1_exp[Inputs];  // 0 for a zero product
  logic [15:0] s1_mant[Inputs];
  logic [Inputs-1:0] s1_nan;
  logic [Inputs-1:0] s1_inf;

  for (genvar lane = 0; lane < Inputs; lane++) begin : g_mul
    logic a_zero, b_zero, a_inf, b_inf, a_nan, b_nan, zero;

    // BF16 subnormals read as zero
    assign a_zero = a[lane][14:7] == 8'd0;
    assign b_zero = b[lane][14:7] == 8'd0;
    assign a_inf  = a[lane][14:7] == 8'hff && a[lane][6:0] == '0;
    assign b_inf  = b[lane][14:7] == 8'hff && b[lane][6:0] == '0;
    assign a_nan  = a[lane][14:7] == 8'hff && a[lane][6:0] != '0;
    assign b_nan  = b[lane][14:7] == 8'hff && b[lane][6:0] != '0;
    assign zero   = !lane_en[lane] || a_zero || b_zero || a_inf || b_inf || a_nan || b_nan;

    always_ff @(posedge clk) begin
      if (en) begin
        s1_sign[lane] <= lane_en[lane] && (a[lane][15] ^ b[lane][15]);
        s1_exp[lane] <= zero ? '0 : ProdExpW'(a[lane][14:7]) + ProdExpW'(b[lane][14:7]);
        s1_mant[lane] <= zero ? '0 : {1'b1, a[lane][6:0]} * {1'b1, b[lane][6:0]};
        s1_nan[lane] <= lane_en[lane] && (a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf));
        s1_inf[lane] <= lane_en[lane] && (a_inf || b_inf);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES 2 AND 3: LARGEST EXPONENT AND SPECIAL VALUES
  // ---------------------------------------------------------------------------
  logic [ProdExpW-1:0] group_max[ExpGroups];
  logic [ProdExpW-1:0] s2_group_max[ExpGroups];
  logic s2_nan, s2_pos_inf, s2_neg_inf;
  logic [Inputs-1:0] s2_sign;
  logic [ProdExpW-1:0] s2_exp[Inputs];
  logic [15:0] s2_mant[Inputs];

  // Pairwise, so a group takes four compare levels instead of a chain of 16.
  logic [ProdExpW-1:0] max_node[ExpGroups][1:2*MaxGroup-1];

  always_comb begin
    for (int group = 0; group < ExpGroups; group++) begin
      for (int leaf = 0; leaf < MaxGroup; leaf++) begin
        max_node[group][MaxGroup+leaf] = (group * MaxGroup + leaf < Inputs) ?
            s1_exp[group*MaxGroup+leaf] : '0;
      end
      for (int node = MaxGroup - 1; node >= 1; node--) begin
        max_node[group][node] = (max_node[group][2*node+1] > max_node[group][2*node]) ?
            max_node[group][2*node+1] : max_node[group][2*node];
      end
      group_max[group] = max_node[group][1];
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s2_group_max <= group_max;
      s2_nan <= |s1_nan || (|(s1_inf & s1_sign) && |(s1_inf & ~s1_sign));
      s2_pos_inf <= |(s1_inf & ~s1_sign);
      s2_neg_inf <= |(s1_inf & s1_sign);
      s2_sign <= s1_sign;
      s2_exp <= s1_exp;
      s2_mant <= s1_mant;
    end
  end

  logic [ProdExpW-1:0] exp_max;
  logic [ProdExpW-1:0] s3_exp_max;
  logic s3_nan, s3_pos_inf, s3_neg_inf;
  logic [Inputs-1:0] s3_sign;
  logic [ProdExpW-1:0] s3_exp[Inputs];
  logic [15:0] s3_mant[Inputs];

  always_comb begin
    exp_max = '0;
    for (int group = 0; group < ExpGroups; group++) begin
      if (s2_group_max[group] > exp_max) exp_max = s2_group_max[group];
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s3_exp_max <= exp_max;
      s3_nan <= s2_nan;
      s3_pos_inf <= s2_pos_inf;
      s3_neg_inf <= s2_neg_inf;
      s3_sign <= s2_sign;
      s3_exp <= s2_exp;
      s3_mant <= s2_mant;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: ALIGNMENT
  // ---------------------------------------------------------------------------
  // Negative products enter in ones' complement, and their count is added as
  // one more term, so no product needs its own incrementer.
  logic [SumW-1:0] terms[Terms];
  logic [SumW-1:0] s4_terms[Terms];
  logic [ProdExpW-1:0] s4_exp_max;
  logic s4_nan, s4_pos_inf, s4_neg_inf;

  for (genvar lane = 0; lane < Inputs; lane++) begin : g_align
    logic [ProdExpW-1:0] distance;
    logic [ WindowW-1:0] magnitude;
    assign distance = s3_exp_max - s3_exp[lane];
    assign magnitude = (distance >= ProdExpW'(WindowW)) ? '0 :
        ({s3_mant[lane], {(WindowW - 16) {1'b0}}} >> distance);
    assign terms[lane] = s3_sign[lane] ? ~SumW'(magnitude) : SumW'(magnitude);
  end

  always_comb begin
    terms[Inputs] = '0;
    for (int lane = 0; lane < Inputs; lane++) terms[Inputs] = terms[Inputs] + SumW'(s3_sign[lane]);
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s4_terms <= terms;
      s4_exp_max <= s3_exp_max;
      s4_nan <= s3_nan;
      s4_pos_inf <= s3_pos_inf;
      s4_neg_inf <= s3_neg_inf;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES 5 AND 6: CARRY-SAVE REDUCTION
  // ---------------------------------------------------------------------------
  logic [SumW-1:0] mid_words[CsaMid];
  logic [SumW-1:0] s5_words[CsaMid];
  logic [SumW-1:0] pair_words[2];
  logic [SumW-1:0] s6_words[2];
  logic [ProdExpW-1:0] s5_exp_max, s6_exp_max;
  logic s5_nan, s5_pos_inf, s5_neg_inf;
  logic s6_nan, s6_pos_inf, s6_neg_inf;

  gxa_csa_tree #(
      .Inputs (Terms),
      .Width  (SumW),
      .Levels (CsaLevelsFirst),
      .Outputs(CsaMid)
  ) u_csa_first (
      .in_words (s4_terms),
      .out_words(mid_words)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      s5_words <= mid_words;
      s5_exp_max <= s4_exp_max;
      s5_nan <= s4_nan;
      s5_pos_inf <= s4_pos_inf;
      s5_neg_inf <= s4_neg_inf;
    end
  end

  gxa_csa_tree #(
      .Inputs (CsaMid),
      .Width  (SumW),
      .Levels (CsaLevels - CsaLevelsFirst),
      .Outputs(2)
  ) u_csa_second (
      .in_words (s5_words),
      .out_words(pair_words)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      s6_words <= pair_words;
      s6_exp_max <= s5_exp_max;
      s6_nan <= s5_nan;
      s6_pos_inf <= s5_pos_inf;
      s6_neg_inf <= s5_neg_inf;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGES 7 AND 8: CARRY PROPAGATION AND MAGNITUDE
  // ---------------------------------------------------------------------------
  logic [SumW-1:0] s7_total;
  logic [ProdExpW-1:0] s7_exp_max, s8_exp_max;
  logic s7_nan, s7_pos_inf, s7_neg_inf;
  logic s8_nan, s8_pos_inf, s8_neg_inf;
  logic s8_sign;
  logic [MagW-1:0] s8_magnitude;

  always_ff @(posedge clk) begin
    if (en) begin
      s7_total <= s6_words[0] + s6_words[1];
      s7_exp_max <= s6_exp_max;
      s7_nan <= s6_nan;
      s7_pos_inf <= s6_pos_inf;
      s7_neg_inf <= s6_neg_inf;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s8_sign <= s7_total[SumW-1];
      s8_magnitude <= s7_total[SumW-1] ? MagW'(-s7_total) : s7_total[MagW-1:0];
      s8_exp_max <= s7_exp_max;
      s8_nan <= s7_nan;
      s8_pos_inf <= s7_pos_inf;
      s8_neg_inf <= s7_neg_inf;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 9: NORMALIZATION
  // ---------------------------------------------------------------------------
  localparam int unsigned LeadW = $clog2(MagW + 1);

  logic [LeadW-1:0] lead_zeros;
  logic [MagW-1:0] s9_normalized;
  logic [LeadW-1:0] s9_lead_zeros;
  logic s9_zero;
  logic s9_sign;
  logic [ProdExpW-1:0] s9_exp_max;
  logic s9_nan, s9_pos_inf, s9_neg_inf;

  always_comb begin
    lead_zeros = LeadW'(MagW);
    for (int bit_index = 0; bit_index < MagW; bit_index++) begin
      if (s8_magnitude[bit_index]) lead_zeros = LeadW'(MagW - 1 - bit_index);
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s9_normalized <= s8_magnitude << lead_zeros;
      s9_lead_zeros <= lead_zeros;
      s9_zero <= s8_magnitude == '0;
      s9_sign <= s8_sign;
      s9_exp_max <= s8_exp_max;
      s9_nan <= s8_nan;
      s9_pos_inf <= s8_pos_inf;
      s9_neg_inf <= s8_neg_inf;
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE 10: ROUNDING
  // ---------------------------------------------------------------------------
  // The window's bit 0 weighs 2^(exp_max - 277) for BF16 products, so a sum
  // whose top bit sits at position p has the biased FP32 exponent
  // p + exp_max - 150.
  localparam int ExpOffset = 141 + WindowW - 16;

  logic [22:0] fraction;
  logic guard, sticky, round_up;
  logic [23:0] rounded;  // carry out means the significand reached 2.0
  logic signed [11:0] exp_final;
  fp32_t result;

  always_comb begin
    fraction = s9_normalized[MagW-2-:23];
    guard = s9_normalized[MagW-25];
    sticky = |s9_normalized[MagW-26:0];
    round_up = guard && (sticky || fraction[0]);
    rounded = {1'b0, fraction} + 24'(round_up);
    exp_final = 12'(MagW - 1) - 12'(s9_lead_zeros) + 12'(s9_exp_max) - 12'(ExpOffset) +
        12'(rounded[23]);

    if (s9_nan) result = Fp32QuietNan;
    else if (s9_pos_inf) result = {1'b0, 8'hff, 23'd0};
    else if (s9_neg_inf) result = {1'b1, 8'hff, 23'd0};
    else if (s9_zero) result = '0;
    else if (exp_final <= 0) result = {s9_sign, 31'd0};
    else if (exp_final >= 255) result = {s9_sign, 8'hff, 23'd0};
    else result = {s9_sign, exp_final[7:0], rounded[22:0]};
  end

  always_ff @(posedge clk) begin
    if (en) sum <= result;
  end

  if (Latency != 10) begin : g_bad_latency
    $error("gxa_sum_tree: the pipeline has 10 stages");
  end

endmodule
