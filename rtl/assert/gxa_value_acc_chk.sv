// Phase, hold register, SRAM and drain rules of gxa_value_acc, bound into every instance.
module gxa_value_acc_chk (
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input logic flush,
    input logic idle,
    input logic take_first,
    input logic take_compute,  // a beat of the running job enters stage B
    input logic phase_open,
    input logic hold_ready,
    input logic reload_done,  // last row read this cycle
    input logic capture_late,
    input logic drain_active,
    input logic sram_write,
    input logic reload_read,
    input logic first_in_b,
    input logic hold_rescaling,  // first beat in stages C to E
    input logic reload_data_valid,
    input logic fifo_in_valid,
    input logic fifo_in_ready,
    input logic drain_valid,
    input logic drain_ready,
    input logic drain_last
);

  a_first_needs_hold :
  assert property (@(posedge clk) disable iff (!rst_n) take_first |-> hold_ready || reload_done)
  else $error("phase started without its hold register loaded");

  // The lanes split a phase's products into two partial sums by cycle parity.
  // Every beat must enter at a cycle offset from its phase's first beat with
  // the parity of its own index, or its token changes partial with the stalls.
  logic cycle_odd;
  logic beat_odd;

  always_ff @(posedge clk) begin
    if (take_first) begin
      cycle_odd <= 1'b1;
      beat_odd  <= 1'b1;
    end else begin
      cycle_odd <= !cycle_odd;
      if (take_compute) beat_odd <= !beat_odd;
    end
  end

  a_beat_parity :
  assert property (@(posedge clk) disable iff (!rst_n || flush || job_start)
      take_compute && phase_open |-> cycle_odd == beat_odd)
  else $error("mid-phase beat taken at a cycle of the wrong parity");

  a_capture_free :
  assert property (@(posedge clk) disable iff (!rst_n || flush) capture_late |-> !drain_active)
  else $error("partials captured over an undrained phase");

  a_sram_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) !(sram_write && reload_read))
  else $error("accumulator SRAM read and written in one cycle");

  // A first beat taken as the reload read its last row sits in stage B as
  // that row lands, and the row is its own.
  logic own_last_row;

  always_ff @(posedge clk) own_last_row <= take_first && reload_done;

  a_hold_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      reload_data_valid |-> !hold_rescaling && (!first_in_b || own_last_row))
  else $error("hold register reloaded before a phase's first beat read it");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fifo_in_valid |-> fifo_in_ready)
  else $error("drain FIFO overrun");

  // disable iff sees only the cycle of the check, so a flush under a stalled
  // beat is excluded in the antecedent
  a_drain_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      drain_valid && !drain_ready && !flush |=> drain_valid && $stable(
      drain_last
  ))
  else $error("drain beat withdrawn");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> idle)
  else $error("job started while the value accumulator held work");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !drain_valid)
  else $error("value accumulator idle with a drain beat pending");

endmodule

bind gxa_value_acc gxa_value_acc_chk u_value_acc_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_start        (job_start),
    .flush            (flush),
    .idle             (idle),
    .take_first       (take && beat_first),
    .take_compute     (take && beat_compute),
    .phase_open       (phase_open),
    .hold_ready       (hold_ready),
    .reload_done      (reload_done),
    .capture_late     (capture_late),
    .drain_active     (drain_active),
    .sram_write       (sram_write),
    .reload_read      (reload_read),
    .first_in_b       (b_first_busy),
    .hold_rescaling   (c_first_busy || d_first_busy || e_first_busy),
    .reload_data_valid(reload_data_valid),
    .fifo_in_valid    (fold_valid[2] && !fold_to_sram[2]),
    .fifo_in_ready    (fifo_in_ready),
    .drain_valid      (drain.valid),
    .drain_ready      (drain.ready),
    .drain_last       (drain.last)
);
