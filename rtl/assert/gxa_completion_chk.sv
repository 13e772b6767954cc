// Ordering rules of the completion queue, bound into gxa_completion.
module gxa_completion_chk
  import gxa_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   alloc,
    input logic    [JobSlotW-1:0] alloc_slot,
    input logic    [JobSlots-1:0] allocated,
    input logic    [JobSlots-1:0] decided,
    input logic    [JobSlotW-1:0] oldest,
    input logic    [         2:0] count,
    input logic                   reject_valid,
    input logic    [JobSlotW-1:0] reject_slot,
    input logic                   job_valid,
    input logic    [JobSlotW-1:0] job_slot_posted,
    input status_e                job_status,
    input logic    [JobSlots-1:0] abort_mask,
    input logic                   job_decided,
    input logic    [JobSlotW-1:0] job_slot,
    input logic                   record_valid,
    input logic                   record_ready,
    input logic    [AxiDataW-1:0] record_data,
    input logic    [         2:0] cpl_free
);

  a_alloc_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> !allocated[alloc_slot] && alloc_slot == JobSlotW'(oldest + JobSlotW'(count)))
  else $error("allocation out of order or to a used entry");

  // An abort hits only before the status is decided, and the sequencer ends a
  // job on the mask, so the job's own result must say so.
  a_aborted_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && abort_mask[job_slot_posted] |-> job_status == StatusAborted)
  else $error("result of an aborted job posted with another status");

  a_decided_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_decided |-> allocated[job_slot] && !decided[job_slot])
  else $error("decided pulse for an entry without a live job");

  a_reject_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      reject_valid |-> allocated[reject_slot] && !decided[reject_slot])
  else $error("reject posted to an entry that is not live");

  a_result_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> allocated[job_slot_posted] && !decided[job_slot_posted])
  else $error("job result posted to an entry that is not live");

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      reject_valid && job_valid |-> reject_slot != job_slot_posted)
  else $error("two results for one entry in one cycle");

  a_record_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> allocated[oldest] && decided[oldest] && cpl_free != '0)
  else $error("record leaves out of order or without ring room");

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !record_ready |=> record_valid && $stable(
      record_data
  ))
  else $error("record request dropped or changed before ready");

endmodule

bind gxa_completion gxa_completion_chk u_completion_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc          (alloc),
    .alloc_slot     (alloc_slot),
    .allocated      (allocated),
    .decided        (decided),
    .oldest         (oldest),
    .count          (3'(count)),
    .reject_valid   (reject_result.valid),
    .reject_slot    (reject_result.slot),
    .job_valid      (job_result.valid),
    .job_slot_posted(job_result.slot),
    .job_status     (job_result.result.status),
    .abort_mask     (abort_mask),
    .job_decided    (job_decided),
    .job_slot       (job_slot),
    .record_valid   (record.valid),
    .record_ready   (record.ready),
    .record_data    (record.data),
    .cpl_free       (cpl_free)
);
