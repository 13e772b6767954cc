// Completion ordering, ring room and progress of gxa_completion.
module gxa_completion_order_chk
  import gxa_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       enable_set,
    input logic                       alloc,
    input logic                       alloc_ready,
    input logic                       reject_valid,
    input logic        [JobSlotW-1:0] reject_slot,
    input job_result_t                reject_data,
    input logic                       job_valid,
    input logic        [JobSlotW-1:0] job_slot_posted,
    input job_result_t                job_data,
    input logic                       record_valid,
    input logic                       record_ready,
    input logic        [AxiDataW-1:0] record_data,
    input logic                       record_done,
    input logic                       cpl_phase,
    input logic        [         2:0] cpl_free,
    input logic                       cpl_advance,
    input logic                       cpl_full,
    input logic        [JobSlots-1:0] room
);

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // Counts since the rings were enabled, so record n carries job n.
  logic        [        31:0] fetched;
  logic        [        31:0] written;  // record handshakes
  logic        [        31:0] retired;  // records with their B response
  logic        [JobSlots-1:0] posted;
  job_result_t                posted_result                             [JobSlots];

  logic        [        31:0] queued;
  logic        [JobSlotW-1:0] head_slot;
  logic        [JobSlotW-1:0] place                                     [JobSlots];

  assign queued = fetched - retired;
  assign head_slot = written[JobSlotW-1:0];

  always_comb begin
    for (int s = 0; s < JobSlots; s++) place[s] = JobSlotW'(s) - retired[JobSlotW-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || enable_set) begin
      fetched <= '0;
      written <= '0;
      retired <= '0;
      posted  <= '0;
    end else begin
      if (alloc) fetched <= fetched + 32'd1;
      if (record_valid && record_ready) written <= written + 32'd1;
      if (cpl_advance) retired <= retired + 32'd1;
      for (int s = 0; s < JobSlots; s++) begin
        if (cpl_advance && retired[JobSlotW-1:0] == JobSlotW'(s)) posted[s] <= 1'b0;
        if (reject_valid && reject_slot == JobSlotW'(s)) posted[s] <= 1'b1;
        if (job_valid && job_slot_posted == JobSlotW'(s)) posted[s] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < JobSlots; s++) begin
      if (reject_valid && reject_slot == JobSlotW'(s)) posted_result[s] <= reject_data;
      else if (job_valid && job_slot_posted == JobSlotW'(s)) posted_result[s] <= job_data;
    end
  end

  // ---------------------------------------------------------------------------
  // ORDER
  // ---------------------------------------------------------------------------
  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> record_data[63:32] == written)
  else $error("record carries seq %0d, expected %0d", record_data[63:32], written);

  a_record_data :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> record_data == record_beat(
      posted_result[head_slot], cpl_phase
  ))
  else $error("record %0d is not the result posted for its job", written);

  a_after_post :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid |-> written != fetched && posted[head_slot])
  else $error("record %0d offered before its result was posted", written);

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> written == retired)
  else $error("record offered while another awaits its B response");

  a_retire_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_advance |-> written != retired)
  else $error("ring tail advanced without a record in flight");

  a_done_retires :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_done && written != retired |-> cpl_advance)
  else $error("B response of the record in flight did not retire it");

  // ---------------------------------------------------------------------------
  // ROOM AND PROGRESS
  // ---------------------------------------------------------------------------
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> cpl_free != '0)
  else $error("record offered with no free ring entry");

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      written == retired && written != fetched && posted[head_slot] && cpl_free != '0
      |-> record_valid)
  else $error("posted head record %0d not offered although the ring has room", written);

  a_cpl_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_full == (written == retired && written != fetched && posted[head_slot] && cpl_free == '0))
  else $error("STATUS.CPL_FULL wrong");

  a_alloc_ready :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_ready == (queued < 32'(JobSlots)))
  else $error("alloc_ready wrong with %0d jobs queued", queued);

  for (genvar s = 0; s < JobSlots; s++) begin : g_room
    a_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        room[s] == (32'(place[s]) < queued && 3'(place[s]) < cpl_free))
    else $error("room[%0d] wrong", s);
  end

endmodule

bind gxa_completion gxa_completion_order_chk u_completion_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable_set     (enable_set),
    .alloc          (alloc),
    .alloc_ready    (alloc_ready),
    .reject_valid   (reject_result.valid),
    .reject_slot    (reject_result.slot),
    .reject_data    (reject_result.result),
    .job_valid      (job_result.valid),
    .job_slot_posted(job_result.slot),
    .job_data       (job_result.result),
    .record_valid   (record.valid),
    .record_ready   (record.ready),
    .record_data    (record.data),
    .record_done    (record.done),
    .cpl_phase      (cpl_phase),
    .cpl_free       (cpl_free),
    .cpl_advance    (cpl_advance),
    .cpl_full       (cpl_full),
    .room           (room)
);
