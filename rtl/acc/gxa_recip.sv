// FP32 reciprocal from a table seed and two Newton steps in fixed point.
module gxa_recip
  import gxa_pkg::*;
#(
    localparam int unsigned Latency = 6
) (
    input  logic  clk,
    input  logic  en,
    input  fp32_t x,
    output fp32_t y
);

  localparam int unsigned SeedBits = 7;
  localparam int unsigned SeedEntries = 1 << SeedBits;

  typedef enum logic [1:0] {
    KindNumber,
    KindInf,
    KindZero,
    KindNan
  } kind_e;

  // seed i is 1 / (1 + (i + 0.5) / 128), Q0.16, the midpoint of its interval
  typedef logic [SeedEntries-1:0][15:0] seed_table_t;

  function automatic seed_table_t make_seed_table();
    seed_table_t table_out;
    for (int index = 0; index < SeedEntries; index++) begin
      table_out[index] = 16'((64'd1 << 24) / (64'd257 + 64'(2 * index)));
    end
    return table_out;
  endfunction

  localparam seed_table_t SeedTable = make_seed_table();

  // ---------------------------------------------------------------------------
  // STAGE 1: UNPACK AND SEED
  // ---------------------------------------------------------------------------
  kind_e kind_in;

  always_comb begin
    if (x[30:23] == 8'hff) kind_in = (x[22:0] != '0) ? KindNan : KindZero;
    else if (x[30:23] == 8'd0) kind_in = KindInf;
    else kind_in = KindNumber;
  end

  logic [23:0] mant;  // Q1.23
  logic [15:0] seed_q;  // Q0.16
  logic [Latency-2:0] sign_pipe;
  kind_e [Latency-2:0] kind_pipe;
  logic [Latency-2:0][7:0] exp_pipe;

  always_ff @(posedge clk) begin
    if (en) begin
      mant <= {1'b1, x[22:0]};
      seed_q <= SeedTable[x[22:23-SeedBits]];
      sign_pipe <= {sign_pipe[Latency-3:0], x[31]};
      kind_pipe <= {kind_pipe[Latency-3:0], kind_in};
      exp_pipe <= {exp_pipe[Latency-3:0], x[30:23]};
    end
  end

  // ---------------------------------------------------------------------------
  // NEWTON STEPS: e = 2 - m y, y' = y e
  // ---------------------------------------------------------------------------
  logic [39:0] first_product;  // Q1.39
  logic [33:0] first_error;  // Q2.32
  logic [15:0] seed_d;
  logic [31:0] y1;  // Q0.32
  logic [55:0] second_product;  // Q1.55
  logic [33:0] second_error;  // Q2.32
  logic [31:0] y1_d;
  logic [33:0] y2;  // Q0.34
  logic [23:0] mant_d1, mant_d2;

  assign first_product  = 40'(mant) * 40'(seed_q);
  assign second_product = 56'(mant_d2) * 56'(y1);

  always_ff @(posedge clk) begin
    if (en) begin
      first_error <= 34'(((41'd2 << 39) - 41'(first_product)) >> 7);
      seed_d <= seed_q;
      mant_d1 <= mant;
      y1 <= 32'((50'(seed_d) * 50'(first_error)) >> 16);
      mant_d2 <= mant_d1;
      second_error <= 34'(((57'd2 << 55) - 57'(second_product)) >> 23);
      y1_d <= y1;
      y2 <= 34'((66'(y1_d) * 66'(second_error)) >> 30);
    end
  end

  // ---------------------------------------------------------------------------
  // ROUND AND PACK
  // ---------------------------------------------------------------------------
  logic [23:0] y_mant;
  logic guard, sticky;
  logic [24:0] rounded;
  logic signed [9:0] y_exp;
  fp32_t result;
  logic sign_out;
  kind_e kind_out;
  logic [7:0] exp_out;

  assign sign_out = sign_pipe[Latency-2];
  assign kind_out = kind_pipe[Latency-2];
  assign exp_out  = exp_pipe[Latency-2];

  always_comb begin
    // y2 is in [0.5, 1) apart from truncation right at 0.5
    if (y2[33]) begin
      y_mant = y2[33:10];
      guard  = y2[9];
      sticky = y2[8:0] != '0;
      y_exp  = 10'sd253 - 10'(exp_out);
    end else begin
      y_mant = y2[32:9];
      guard  = y2[8];
      sticky = y2[7:0] != '0;
      y_exp  = 10'sd252 - 10'(exp_out);
    end
    rounded = {1'b0, y_mant} + 25'(guard && (sticky || y_mant[0]));
    if (rounded[24]) y_exp = y_exp + 10'sd1;

    case (kind_out)
      KindNan:  result = Fp32QuietNan;
      KindInf:  result = {sign_out, 8'hff, 23'd0};
      KindZero: result = {sign_out, 31'd0};
      default: begin
        if (y_exp <= 10'sd0) result = {sign_out, 31'd0};
        else if (rounded[24]) result = {sign_out, y_exp[7:0], rounded[23:1]};
        else result = {sign_out, y_exp[7:0], rounded[22:0]};
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (en) y <= result;
  end

endmodule
