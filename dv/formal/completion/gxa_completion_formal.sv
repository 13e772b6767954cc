// Formal harness for the completion queue with the completion ring pointers.
module gxa_completion_formal
  import gxa_pkg::*;
#(
    parameter int unsigned CplSizeLog2 = 1
) (
    input logic clk,

    // descriptor fetch and register writes
    input logic        fetch,
    input logic        ctrl_enable,
    input logic        enable_set,
    input logic [15:0] job_tail,

    // results
    input logic                       reject_valid,
    input logic        [JobSlotW-1:0] reject_slot,
    input job_result_t                reject_data,
    input logic                       job_valid,
    input logic        [JobSlotW-1:0] job_slot_posted,
    input job_result_t                job_data,

    // write master
    input logic       record_ready,
    input logic       record_done,
    input logic [1:0] record_resp,

    // software and sequencer
    input logic                consume,      // software returns one record
    input logic                abort_valid,
    input logic [        31:0] abort_seq,
    input logic                job_start,
    input logic [JobSlotW-1:0] job_slot,
    input logic                job_decided
);

  localparam int unsigned CplEntries = 1 << CplSizeLog2;
  localparam logic [63:0] CplBase = 64'h0000_0040_0000_1000;
  localparam logic [15:0] CplMask = 16'(CplEntries - 1);

  // Held low in the first cycle only.
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic                job_pending;
  logic [        63:0] job_desc_addr;
  logic [        15:0] job_ring_index;
  logic [        31:0] next_seq;
  logic                alloc_ready;
  logic                cpl_advance;
  logic [        63:0] cpl_record_addr;
  logic                cpl_phase;
  logic [         2:0] cpl_free;
  logic [        15:0] job_head;
  logic [        15:0] cpl_tail;
  logic [        15:0] cpl_head;
  logic [JobSlots-1:0] abort_mask;
  logic                abort_hit;
  logic [JobSlots-1:0] room;
  logic [        31:0] cur_seq;
  logic                busy;
  logic                cpl_full;
  logic                irq_done;
  logic                irq_error;
  logic [        31:0] cnt_jobs;
  logic [        31:0] cnt_errors;

  gxa_result_if reject_if ();
  gxa_result_if job_if ();
  gxa_record_if record_if ();

  assign reject_if.valid = reject_valid;
  assign reject_if.slot = reject_slot;
  assign reject_if.result = reject_data;
  assign job_if.valid = job_valid;
  assign job_if.slot = job_slot_posted;
  assign job_if.result = job_data;
  assign record_if.ready = record_ready;
  assign record_if.done = record_done;
  assign record_if.done_resp = record_resp;

  gxa_ring_ctrl u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .enable_set     (enable_set),
      .job_base       (64'h0),
      .job_size       (5'd2),
      .job_tail       (job_tail),
      .cpl_base       (CplBase),
      .cpl_size       (5'(CplSizeLog2)),
      .cpl_head       (cpl_head),
      .job_pending    (job_pending),
      .job_desc_addr  (job_desc_addr),
      .job_ring_index (job_ring_index),
      .next_seq       (next_seq),
      .job_fetch      (fetch),
      .cpl_advance    (cpl_advance),
      .cpl_record_addr(cpl_record_addr),
      .cpl_phase      (cpl_phase),
      .cpl_free       (cpl_free),
      .job_head       (job_head),
      .cpl_tail       (cpl_tail)
  );

  gxa_completion u_completion (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc          (fetch),
      .alloc_seq      (next_seq),
      .alloc_ready    (alloc_ready),
      .reject_result  (reject_if),
      .job_result     (job_if),
      .record         (record_if),
      .cpl_record_addr(cpl_record_addr),
      .cpl_phase      (cpl_phase),
      .cpl_free       (cpl_free),
      .cpl_advance    (cpl_advance),
      .abort_valid    (abort_valid),
      .abort_seq      (abort_seq),
      .abort_mask     (abort_mask),
      .abort_hit      (abort_hit),
      .room           (room),
      .job_start      (job_start),
      .job_slot       (job_slot),
      .job_decided    (job_decided),
      .cur_seq        (cur_seq),
      .enable_set     (enable_set),
      .busy           (busy),
      .cpl_full       (cpl_full),
      .record_done    (irq_done),
      .record_error   (irq_error),
      .cnt_jobs       (cnt_jobs),
      .cnt_errors     (cnt_errors)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  // Counts since the rings were enabled. Job n has sequence number n and takes
  // slot n mod 4, and record n goes to ring index n mod size.
  logic        [        31:0] fetched;
  logic        [        31:0] written;  // record handshakes
  logic        [        31:0] retired;  // record B responses
  logic        [        31:0] consumed;  // records returned by software
  logic        [JobSlots-1:0] posted;
  job_result_t                posted_result                             [JobSlots];

  logic        [        31:0] queued;
  logic        [        31:0] unread;
  logic        [        31:0] ring_free;
  logic        [JobSlotW-1:0] head_slot;
  logic        [JobSlotW-1:0] place                                     [JobSlots];
  logic        [JobSlots-1:0] live;
  logic                       handshake;

  assign queued    = fetched - retired;
  assign unread    = written - consumed;
  assign ring_free = 32'(CplEntries - 1) - (retired - consumed);
  assign head_slot = written[JobSlotW-1:0];
  assign handshake = record_if.valid && record_ready;

  // Software writes the unmasked count, because doorbells are taken modulo
  // the ring size.
  assign cpl_head  = consumed[15:0];

  always_comb begin
    for (int s = 0; s < JobSlots; s++) begin
      place[s] = JobSlotW'(s) - retired[JobSlotW-1:0];
      live[s]  = (32'(place[s]) < queued) && !posted[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || enable_set) begin
      fetched  <= '0;
      written  <= '0;
      retired  <= '0;
      consumed <= '0;
      posted   <= '0;
    end else begin
      if (fetch) fetched <= fetched + 32'd1;
      if (handshake) written <= written + 32'd1;
      if (record_done) retired <= retired + 32'd1;
      if (consume) consumed <= consumed + 32'd1;
      for (int s = 0; s < JobSlots; s++) begin
        if (record_done && retired[JobSlotW-1:0] == JobSlotW'(s)) posted[s] <= 1'b0;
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
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // Enabling the rings is only defined with no job in the queue. Results carry
  // the sequence number of their job, as the descriptor check and the
  // sequencer stamp it.
  always_comb begin
    if (rst_n) begin
      assume (!fetch || (job_pending && alloc_ready));
      assume (!enable_set || (ctrl_enable && queued == '0));
      assume (!reject_valid || live[reject_slot]);
      assume (!job_valid || live[job_slot_posted]);
      assume (!(reject_valid && job_valid && reject_slot == job_slot_posted));
      assume (!reject_valid || reject_data.seq == retired + 32'(place[reject_slot]));
      assume (!job_valid || job_data.seq == retired + 32'(place[job_slot_posted]));
      assume (!record_done || written != retired);
      assume (!consume || consumed != retired);
    end
  end

  // ---------------------------------------------------------------------------
  // ORDERING PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // record n carries job n, its posted result and the phase of its pass
      if (record_if.valid) begin
        a_ring_order : assert (record_if.data[63:32] == written);
        a_record_data :
        assert (record_if.data == record_beat(posted_result[head_slot], !written[CplSizeLog2]));
        a_record_addr : assert (record_if.addr == CplBase + {42'b0, written[15:0] & CplMask, 6'b0});
        // only after its result is posted, for a fetched job
        a_after_post : assert (written != fetched && posted[head_slot]);
        // one record at a time, so no job gets a second one
        a_one_in_flight : assert (written == retired);
        // never into a full ring
        a_ring_room : assert (unread < 32'(CplEntries - 1));
      end

      // a posted head record is offered in the first cycle the ring has room
      a_progress :
      assert (!(written == retired && written != fetched && posted[head_slot] &&
                unread < 32'(CplEntries - 1)) || record_if.valid);

      // STATUS.CPL_FULL while a posted head record waits for room
      a_cpl_full :
      assert (cpl_full == (written == retired && written != fetched && posted[head_slot] &&
                           unread >= 32'(CplEntries - 1)));

      // an entry is free exactly while fewer than four jobs are queued
      a_alloc_ready : assert (alloc_ready == (queued < 32'(JobSlots)));
    end
  end

  // dispatch room: every record ahead of the job and its own fit in the ring
  for (genvar s = 0; s < JobSlots; s++) begin : g_room
    always_comb begin
      if (rst_n) begin
        a_room : assert (room[s] == (32'(place[s]) < queued && 32'(place[s]) < ring_free));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // Without these, induction starts from queue states that no run reaches,
  // such as a decided entry whose stored result differs from the posted one.
  always_comb begin
    if (rst_n) begin
      a_queued_bound : assert (queued <= 32'(JobSlots));
      a_written_bound : assert (written - retired <= 32'd1 && written - retired <= queued);
      a_in_flight_posted : assert (written == retired || posted[retired[JobSlotW-1:0]]);
      a_unread_bound : assert (unread <= 32'(CplEntries - 1) && retired - consumed <= unread);
      a_count : assert (32'(u_completion.count) == queued);
      a_oldest : assert (u_completion.oldest == retired[JobSlotW-1:0]);
      a_issued : assert (u_completion.issued == (written != retired));
      a_next_seq : assert (u_ring.next_seq == fetched);
      a_tail : assert (u_ring.cpl_tail == (retired[15:0] & CplMask));
      a_phase : assert (u_ring.cpl_phase == !retired[CplSizeLog2]);
    end
  end

  for (genvar s = 0; s < JobSlots; s++) begin : g_entry
    always_comb begin
      if (rst_n) begin
        a_allocated : assert (u_completion.allocated[s] == (32'(place[s]) < queued));
        a_decided : assert (u_completion.decided[s] == posted[s]);
        a_posted_live : assert (!posted[s] || 32'(place[s]) < queued);
        if (32'(place[s]) < queued) begin
          a_entry_seq : assert (u_completion.entry_seq[s] == retired + 32'(place[s]));
        end
        if (posted[s]) begin
          a_entry_result : assert (u_completion.entry_result[s] == posted_result[s]);
          a_result_seq : assert (posted_result[s].seq == retired + 32'(place[s]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COVER
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      c_full_queue : cover (queued == 32'(JobSlots) && posted == '1);
      c_ring_full_wait : cover (cpl_full && queued == 32'(JobSlots));
      c_second_pass : cover (handshake && !record_if.data[16] && written >= 32'(CplEntries + 1));
      c_third_pass : cover (handshake && written == 32'(2 * CplEntries + 1));
    end
  end

endmodule
