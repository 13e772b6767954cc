// In-order completion queue with abort matching and completion ring room.
module gxa_completion
  import gxa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation, one entry a fetched descriptor
    input  logic        alloc,
    input  logic [31:0] alloc_seq,
    output logic        alloc_ready, // an entry is free

    // results by slot
    gxa_result_if.sink reject_result,  // descriptor check
    gxa_result_if.sink job_result,     // sequencer

    // record writes
           gxa_record_if.source                record,
    input  logic                [AxiAddrW-1:0] cpl_record_addr,
    input  logic                               cpl_phase,
    input  logic                [         2:0] cpl_free,
    output logic                               cpl_advance,

    // abort
    input  logic                abort_valid,
    input  logic [        31:0] abort_seq,
    output logic [JobSlots-1:0] abort_mask,
    output logic                abort_hit,

    // dispatch and running job
    output logic [JobSlots-1:0] room,
    input  logic                job_start,
    input  logic [JobSlotW-1:0] job_slot,
    input  logic                job_decided,  // status of the running job fixed
    output logic [        31:0] cur_seq,
    input  logic                enable_set,

    // status, interrupt and counters
    output logic        busy,
    output logic        cpl_full,
    output logic        record_done,
    output logic        record_error,
    output logic [31:0] cnt_jobs,
    output logic [31:0] cnt_errors
);

  localparam int unsigned CountW = $clog2(JobSlots + 1);

  // ---------------------------------------------------------------------------
  // ENTRIES
  // ---------------------------------------------------------------------------
  logic        [JobSlots-1:0] allocated;
  logic        [JobSlots-1:0] decided;
  logic        [        31:0] entry_seq                                          [JobSlots];
  job_result_t                entry_result                                       [JobSlots];
  logic        [JobSlotW-1:0] oldest;  // slot of the oldest entry
  logic        [  CountW-1:0] count;
  logic                       issued;  // the oldest entry's record is on its way

  logic        [JobSlotW-1:0] alloc_slot;
  logic        [JobSlots-1:0] alloc_onehot;
  logic        [JobSlots-1:0] reject_onehot;
  logic        [JobSlots-1:0] job_onehot;
  logic        [JobSlots-1:0] posting;
  logic                       retire;

  assign alloc_slot = alloc_seq[JobSlotW-1:0];
  assign alloc_ready = (count != CountW'(JobSlots));
  assign reject_result.ready = 1'b1;
  assign job_result.ready = 1'b1;

  always_comb begin
    alloc_onehot  = '0;
    reject_onehot = '0;
    job_onehot    = '0;
    if (alloc) alloc_onehot[alloc_slot] = 1'b1;
    if (reject_result.valid) reject_onehot[reject_result.slot] = 1'b1;
    if (job_result.valid) job_onehot[job_result.slot] = 1'b1;
  end

  assign posting = reject_onehot | job_onehot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
      decided   <= '0;
      oldest    <= '0;
      count     <= '0;
      issued    <= 1'b0;
    end else begin
      for (int s = 0; s < JobSlots; s++) begin
        if (retire && oldest == JobSlotW'(s)) begin
          allocated[s] <= 1'b0;
          decided[s]   <= 1'b0;
        end
        if (alloc_onehot[s]) allocated[s] <= 1'b1;
        if (posting[s]) decided[s] <= 1'b1;
      end
      if (enable_set && count == '0) oldest <= '0;
      else if (retire) oldest <= oldest + 1'b1;
      count <= count + CountW'(alloc) - CountW'(retire);
      if (record.valid && record.ready) issued <= 1'b1;
      else if (retire) issued <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < JobSlots; s++) begin
      if (alloc_onehot[s]) entry_seq[s] <= alloc_seq;
      if (reject_onehot[s]) entry_result[s] <= reject_result.result;
      else if (job_onehot[s]) entry_result[s] <= job_result.result;
    end
  end

  // ---------------------------------------------------------------------------
  // RECORD OUT
  // ---------------------------------------------------------------------------
  // The oldest entry leaves once decided and the ring has a free entry. Only one
  // record is in flight, so the free count covers it until its B response.
  logic head_ready;

  assign head_ready = allocated[oldest] && decided[oldest] && !issued;
  assign record.valid = head_ready && (cpl_free != '0);
  assign record.addr = cpl_record_addr;
  assign record.data = record_beat(entry_result[oldest], cpl_phase);
  assign retire = issued && record.done;
  assign cpl_advance = retire;
  assign cpl_full = head_ready && (cpl_free == '0);
  assign busy = |allocated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_done  <= 1'b0;
      record_error <= 1'b0;
      cnt_jobs     <= '0;
      cnt_errors   <= '0;
    end else begin
      record_done  <= retire;
      record_error <= retire && (entry_result[oldest].status != StatusOk);
      if (retire) begin
        cnt_jobs <= cnt_jobs + 32'd1;
        if (entry_result[oldest].status != StatusOk) cnt_errors <= cnt_errors + 32'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ROOM
  // ---------------------------------------------------------------------------
  // Entry s sits (s - oldest) places behind the oldest, so it needs more free
  // ring entries than that.
  always_comb begin
    for (int s = 0; s < JobSlots; s++) begin
      logic [JobSlotW-1:0] place;
      place   = JobSlotW'(s) - oldest;
      room[s] = allocated[s] && (cpl_free > 3'(place));
    end
  end

  // ---------------------------------------------------------------------------
  // ABORT
  // ---------------------------------------------------------------------------
  // A job is live from its allocation until its status is decided. The
  // running job's status is fixed by the sequencer, often well before its
  // result is posted after the drain, and an abort in that same cycle misses.
  logic [JobSlots-1:0] live;
  logic [JobSlots-1:0] abort_match;
  logic [JobSlots-1:0] closed;  // running job's status fixed, result not posted
  logic [JobSlots-1:0] closing;

  always_comb begin
    closing = '0;
    if (job_decided) closing[job_slot] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed <= '0;
    end else begin
      closed <= (closed | closing) & ~alloc_onehot;
    end
  end

  assign live = ((allocated & ~decided & ~closed) | alloc_onehot) & ~posting & ~closing;

  always_comb begin
    for (int s = 0; s < JobSlots; s++) begin
      logic [31:0] seq;
      seq = alloc_onehot[s] ? alloc_seq : entry_seq[s];
      abort_match[s] = abort_valid && live[s] && (seq == abort_seq);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_mask <= '0;
      abort_hit  <= 1'b0;
    end else begin
      abort_mask <= (abort_mask & ~alloc_onehot) | abort_match;
      if (abort_valid) abort_hit <= |abort_match;
    end
  end

  // ---------------------------------------------------------------------------
  // RUNNING JOB
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_seq <= '0;
    end else if (enable_set) begin
      cur_seq <= '0;
    end else if (job_start) begin
      cur_seq <= entry_seq[job_slot];
    end
  end

  // done_resp is not part of the record outcome
  logic unused_done_resp;
  assign unused_done_resp = ^record.done_resp;

endmodule
