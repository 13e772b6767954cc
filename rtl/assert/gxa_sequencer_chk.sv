// Job, ticket, flush and result rules of gxa_sequencer, bound into every instance.
module gxa_sequencer_chk
  import gxa_pkg::*;
#(
    parameter int unsigned IdleUnits = 8
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      job_valid,
    input logic                                      job_ready,
    input logic        [ JobSlotW-1:0]               job_in_slot,
    input logic        [ JobSlots-1:0]               room,
    input logic        [ JobSlots-1:0]               abort_mask,
    input logic                                      job_start,
    input desc_t                                     job_desc,
    input logic        [ JobSlotW-1:0]               job_slot,
    input logic                                      flush,
    input logic                                      job_decided,
    input logic        [IdleUnits-1:0]               unit_idle,
    input logic                                      ticket_valid,
    input logic                                      ticket_ready,
    input ticket_t                                   ticket,
    input logic                                      result_valid,
    input logic                                      result_ready,
    input logic        [ JobSlotW-1:0]               result_slot,
    input job_result_t                               result,
    input logic        [          1:0][JobSlots-1:0] slot_busy,
    input logic        [ JobSlots-1:0]               drop_slot
);

  logic taken;
  logic running_busy;
  assign taken = job_valid && job_ready;
  assign running_busy = slot_busy[0][job_slot] || slot_busy[1][job_slot];

  // BROADCAST
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |=> !job_start)
  else $error("job_start longer than one cycle");

  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush)
  else $error("flush longer than one cycle");

  a_start_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> $past(taken))
  else $error("job_start without a job taken");

  a_desc_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !taken |=> $stable(
      job_desc
  ) && $stable(
      job_slot
  ))
  else $error("job_desc changed while a job is held");

  // DECIDED PULSE
  logic decided_seen;  // since the last job_start

  always_ff @(posedge clk) begin
    if (!rst_n) decided_seen <= 1'b0;
    else if (job_start) decided_seen <= 1'b0;
    else if (job_decided) decided_seen <= 1'b1;
  end

  a_decided_once :
  assert property (@(posedge clk) disable iff (!rst_n) job_decided |-> !decided_seen && !job_start)
  else $error("second decided pulse for one job");

  a_flush_after_decided :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> $past(job_decided))
  else $error("flush without the status decided in the cycle before");

  a_decided_not_posting :
  assert property (@(posedge clk) disable iff (!rst_n) job_decided |-> !result_valid)
  else $error("decided pulse while a result is offered");

  // DISPATCH
  a_room_or_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken |-> room[job_in_slot] || abort_mask[job_in_slot])
  else $error("job taken without room for its record");

  // TICKETS
  // Valid may drop only with flush, which empties the ticket queue.
  a_ticket_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ticket_valid && !ticket_ready |=> flush || (ticket_valid && $stable(
      ticket
  )))
  else $error("ticket dropped or changed while stalled");

  a_ticket_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ticket_valid |-> ticket.slot == job_slot)
  else $error("ticket of another slot");

  a_ticket_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      ticket_valid |-> ticket.tokens <= TokenCountW'(TileTokens))
  else $error("ticket token count beyond a tile");

  a_drain_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      ticket_valid && ticket.drain_only |-> ticket.tokens == '0)
  else $error("drain-only ticket with tokens");

  a_no_ticket_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !ticket_valid)
  else $error("ticket offered in the flush cycle");

  // DROP AND RESULT
  a_drop_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(drop_slot))
  else $error("more than one slot dropped");

  a_drop_running :
  assert property (@(posedge clk) disable iff (!rst_n) drop_slot != '0 |-> drop_slot[job_slot])
  else $error("dropped slot is not the running job");

  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready |=> result_valid && $stable(
      result
  ) && $stable(
      result_slot
  ))
  else $error("result dropped or changed while stalled");

  a_drained_post :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      result_valid
  ) && (drop_slot != '0) |-> $past(
      &unit_idle
  ) && !$past(
      running_busy
  ))
  else $error("flushed job posted before the drain ended");

  a_result_slot :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_slot == job_slot)
  else $error("result posted for another slot");

endmodule

bind gxa_sequencer gxa_sequencer_chk #(
    .IdleUnits(IdleUnits)
) u_sequencer_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (job.valid),
    .job_ready   (job.ready),
    .job_in_slot (job.slot),
    .room        (room),
    .abort_mask  (abort_mask),
    .job_start   (job_start),
    .job_desc    (job_desc),
    .job_slot    (job_slot),
    .flush       (flush),
    .job_decided (job_decided),
    .unit_idle   (unit_idle),
    .ticket_valid(tickets.valid),
    .ticket_ready(tickets.ready),
    .ticket      (tickets.ticket),
    .result_valid(job_result.valid),
    .result_ready(job_result.ready),
    .result_slot (job_result.slot),
    .result      (job_result.result),
    .slot_busy   (slot_busy),
    .drop_slot   (drop_slot)
);
