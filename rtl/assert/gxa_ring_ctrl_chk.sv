// Completion ring pointers, phase and free count of gxa_ring_ctrl.
module gxa_ring_ctrl_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        enable_set,
    input logic [ 4:0] cpl_size,
    input logic [15:0] cpl_head,
    input logic [15:0] cpl_tail,
    input logic        cpl_phase,
    input logic [ 2:0] cpl_free,
    input logic        cpl_advance
);

  logic [15:0] mask;
  logic [15:0] next_tail;
  logic        has_room;
  logic [15:0] tail_after;
  logic        phase_after;

  assign mask = 16'((17'd1 << cpl_size) - 17'd1);
  assign next_tail = (cpl_tail + 16'd1) & mask;
  assign has_room = next_tail != (cpl_head & mask);
  assign tail_after = cpl_advance ? next_tail : cpl_tail;
  assign phase_after = (cpl_advance && cpl_tail == mask) ? !cpl_phase : cpl_phase;

  // expected pointers one cycle on, unless the rings were enabled
  logic [15:0] tail_expected;
  logic        phase_expected;
  logic        stepped;

  always_ff @(posedge clk) begin
    tail_expected  <= tail_after;
    phase_expected <= phase_after;
    stepped        <= rst_n && !enable_set;
  end

  a_free_room :
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_free != '0) == has_room)
  else $error("free count %0d with tail %0d and head %0d", cpl_free, cpl_tail, cpl_head);

  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      16'(cpl_free) <= ((cpl_head - cpl_tail - 16'd1) & mask))
  else $error("free count %0d above the free entries", cpl_free);

  a_tail_step :
  assert property (@(posedge clk) disable iff (!rst_n) stepped |-> cpl_tail == tail_expected)
  else $error("ring tail %0d, expected %0d", cpl_tail, tail_expected);

  a_phase_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) stepped |-> cpl_phase == phase_expected)
  else $error("record phase did not flip exactly at the wrap");

  a_enable :
  assert property (@(posedge clk) disable iff (!rst_n) enable_set |=> cpl_tail == '0 && cpl_phase)
  else $error("enabling the rings did not reset the tail and phase");

endmodule

bind gxa_ring_ctrl gxa_ring_ctrl_chk u_ring_ctrl_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .enable_set (enable_set),
    .cpl_size   (cpl_size),
    .cpl_head   (cpl_head),
    .cpl_tail   (cpl_tail),
    .cpl_phase  (cpl_phase),
    .cpl_free   (cpl_free),
    .cpl_advance(cpl_advance)
);
