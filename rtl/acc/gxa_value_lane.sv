// One FP32 accumulator lane: acc = acc x 2^-shift + p x v, with even and odd partial sums.
module gxa_value_lane
  import gxa_pkg::*;
  import gxa_fp_pkg::fp32_max;
  import gxa_fp_pkg::fp32_scale_down;
#(
    localparam int unsigned ShiftW = 9
) (
    input logic clk,
    input logic rst_n,

    // MODE
    input logic max_mode_next,  // pooled max: fold with max instead of add

    // PRODUCT STAGE
    input fp32_t prob,
    input fp32_t value,
    input logic  gate,   // addend replaced by the identity, taken with prob and value

    // HOLD REGISTER
    input logic               hold_load,
    input fp32_t              hold_value,
    input logic               rescale,     // one cycle before mac_first
    input logic  [ShiftW-1:0] shift,
    input logic               shift_flush,

    // ACCUMULATE STAGE
    input logic mac_first_next,  // the phase's first product arrives next cycle

    // DRAIN
    input  logic  capture_early,  // partial of the phase's second-to-last cycle
    input  logic  capture_late,   // partial of the phase's last cycle
    input  logic  early_empty,    // one-cycle phase, the second partial never started
    output fp32_t drain_early,
    output fp32_t drain_late
);

  fp32_t identity;
  fp32_t product;
  logic  max_mode;
  logic  mac_first;  // start the even partial from the hold register
  logic  mac_second;  // start the odd partial from the identity
  logic  [1:0] gate_q;  // follows the two multiplier stages
  fp32_t hold_q;
  fp32_t loop_sum;
  fp32_t loop_a;
  fp32_t addend;
  fp32_t max_first;
  fp32_t max_second;
  fp32_t max_loop;
  fp32_t max_a;
  fp32_t add_a;
  fp32_t add_b;

  // The mode is registered in every lane, one flop feeding all 1,024 being too
  // slow. The extra cycle is safe because the descriptor holds still over a
  // job and its first product reaches the lanes several cycles after the start.
  always_ff @(posedge clk) begin
    if (!rst_n) max_mode <= 1'b0;
    else max_mode <= max_mode_next;
  end

  // -0 leaves every sum unchanged, including -0 itself
  assign identity = max_mode ? Fp32NegInf : 32'h8000_0000;

  // ---------------------------------------------------------------------------
  // PRODUCT
  // ---------------------------------------------------------------------------
  // Weights and values are flushed where they enter, so only the product
  // needs the subnormal range.
  gxa_fp32_mul #(
      .Stages           (2),
      .Subnormals       (1'b1),
      .SubnormalOperands(1'b0)
  ) u_mul (
      .clk    (clk),
      .en     (1'b1),
      .a      (prob),
      .b      (value),
      .product(product)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) gate_q <= '1;
    else gate_q <= {gate_q[0], gate};
  end

  assign addend = gate_q[1] ? identity : product;

  // ---------------------------------------------------------------------------
  // HOLD REGISTER AND RESCALE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (hold_load) hold_q <= hold_value;
    else if (rescale) hold_q <= shift_flush ? {hold_q[31], 31'd0} : fp32_scale_down(hold_q, shift);
  end

  // ---------------------------------------------------------------------------
  // ACCUMULATE LOOP
  // ---------------------------------------------------------------------------
  // Each lane registers its own phase controls. One flop feeding all 1,024
  // lanes left the select tree in the loop's adder cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_first  <= 1'b0;
      mac_second <= 1'b0;
    end else begin
      mac_first  <= mac_first_next;
      mac_second <= mac_first;
    end
  end

  always_comb begin
    if (mac_first) loop_a = hold_q;
    else if (mac_second) loop_a = identity;
    else loop_a = loop_sum;
  end

  // In max mode the adder only adds -0, so the loop keeps its two stages. The
  // maximum is taken against each start value before the phase controls
  // choose one, because those controls and max_mode reach all 1,024 lanes
  // and arrive late. A gated addend is -Inf there, which only quiets a NaN.
  function automatic fp32_t quieted(fp32_t value_in);
    if (value_in[30:23] == 8'hff && value_in[22:0] != '0) return Fp32QuietNan;
    return value_in;
  endfunction

  assign max_first = gate_q[1] ? quieted(hold_q) : fp32_max(hold_q, product);
  assign max_second = gate_q[1] ? Fp32NegInf : quieted(product);
  assign max_loop = gate_q[1] ? quieted(loop_sum) : fp32_max(loop_sum, product);

  always_comb begin
    if (mac_first) max_a = max_first;
    else if (mac_second) max_a = max_second;
    else max_a = max_loop;
  end

  assign add_a = max_mode ? max_a : loop_a;
  assign add_b = max_mode ? 32'h8000_0000 : addend;

  gxa_fp32_add #(
      .Subnormals(1'b1)
  ) u_add (
      .clk(clk),
      .en (1'b1),
      .a  (add_a),
      .b  (add_b),
      .sum(loop_sum)
  );

  // ---------------------------------------------------------------------------
  // DRAIN REGISTERS
  // ---------------------------------------------------------------------------
  // Reset as well, so the lane's outputs are known from reset on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_early <= '0;
      drain_late  <= '0;
    end else begin
      if (capture_early) drain_early <= early_empty ? identity : loop_sum;
      if (capture_late) drain_late <= loop_sum;
    end
  end

endmodule
