// Completion order, ring room, phase and abort matching of gxa_completion with gxa_ring_ctrl and gxa_irq.
module tb_completion;
  import gxa_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam logic [63:0] CplBase = 64'h0000_0040_0000_1000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                ctrl_enable;
  logic                enable_set;
  logic [         4:0] cpl_size;
  logic [        15:0] cpl_head;
  logic                job_pending;
  logic [        63:0] job_desc_addr;
  logic [        15:0] job_ring_index;
  logic [        31:0] next_seq;
  logic                alloc;
  logic                alloc_ready;
  logic                cpl_advance;
  logic [        63:0] cpl_record_addr;
  logic                cpl_phase;
  logic [         2:0] cpl_free;
  logic [        15:0] job_head;
  logic [        15:0] cpl_tail;
  logic                abort_valid;
  logic [        31:0] abort_seq;
  logic [JobSlots-1:0] abort_mask;
  logic                abort_hit;
  logic [JobSlots-1:0] room;
  logic                job_start;
  logic [JobSlotW-1:0] job_slot;
  logic                job_decided;
  logic [        31:0] cur_seq;
  logic                busy;
  logic                cpl_full;
  logic                record_done;
  logic                record_error;
  logic [        31:0] cnt_jobs;
  logic [        31:0] cnt_errors;
  logic [         1:0] irq_status;
  logic                irq;

  gxa_result_if reject_if ();
  gxa_result_if job_if ();
  gxa_record_if record_if ();

  gxa_ring_ctrl u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .enable_set     (enable_set),
      .job_base       (64'h0),
      .job_size       (5'd16),
      .job_tail       (16'hffff),
      .cpl_base       (CplBase),
      .cpl_size       (cpl_size),
      .cpl_head       (cpl_head),
      .job_pending    (job_pending),
      .job_desc_addr  (job_desc_addr),
      .job_ring_index (job_ring_index),
      .next_seq       (next_seq),
      .job_fetch      (alloc),
      .cpl_advance    (cpl_advance),
      .cpl_record_addr(cpl_record_addr),
      .cpl_phase      (cpl_phase),
      .cpl_free       (cpl_free),
      .job_head       (job_head),
      .cpl_tail       (cpl_tail)
  );

  gxa_completion u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc          (alloc),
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
      .record_done    (record_done),
      .record_error   (record_error),
      .cnt_jobs       (cnt_jobs),
      .cnt_errors     (cnt_errors)
  );

  gxa_irq u_irq (
      .clk         (clk),
      .rst_n       (rst_n),
      .record_done (record_done),
      .record_error(record_error),
      .irq_enable  (2'b11),
      .irq_clear   (2'b00),
      .irq_status  (irq_status),
      .irq         (irq)
  );

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [31:0] seq;
    bit          decided;
    bit          started;
    bit          closed;   // running job's status decided, result not yet posted
    bit          aborted;
    job_result_t result;
  } entry_t;

  entry_t queue[$];  // allocation order, oldest first
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;
  int unsigned written = 0;  // records acknowledged
  int unsigned consumed = 0;  // records read by software
  int unsigned records_seen = 0;
  int unsigned hits = 0;
  int unsigned misses = 0;
  int unsigned error_records = 0;
  bit in_flight = 0;  // a record handshake done, B not yet returned
  bit expect_hit_valid = 0;
  bit expect_hit;
  logic [31:0] ring_seq[int];  // records in memory, by ring index
  bit ring_phase[int];
  bit software_paused = 0;
  int unsigned ring_entries;
  bit running = 0;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  function automatic int unsigned place_of(logic [JobSlotW-1:0] slot);
    foreach (queue[i]) if (queue[i].seq[JobSlotW-1:0] == slot) return i;
    return 99;
  endfunction

  function automatic int unsigned free_entries();
    return ring_entries - 1 - (written - consumed);
  endfunction

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("TEST FAILED watchdog after %0d cycles: %0d entries, written %0d, consumed %0d",
               cycles, queue.size(), written, consumed);
      $display(
          "  dut: valid %b issued %b free %0d oldest %0d allocated %b decided %b tail %0d head %0d",
          record_if.valid, u_dut.issued, cpl_free, u_dut.oldest, u_dut.allocated, u_dut.decided,
          cpl_tail, cpl_head);
      foreach (queue[i]) begin
        $display("  seq %0d decided %b started %b", queue[i].seq, queue[i].decided,
                 queue[i].started);
      end
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      logic [JobSlots-1:0] posting;
      logic [JobSlots-1:0] closing;
      bit hit;
      posting = '0;
      closing = '0;

      // status bits against the model before this edge
      checks++;
      if (cpl_full !== (queue.size() != 0 && queue[0].decided && !in_flight && free_entries() == 0)) begin
        fail("STATUS.CPL_FULL wrong");
      end
      if (busy !== (queue.size() != 0)) fail("STATUS.BUSY wrong");

      // room for every allocated entry, checked against the ring model
      for (int s = 0; s < JobSlots; s++) begin
        int unsigned place;
        bit want;
        place = place_of(JobSlotW'(s));
        want  = (place != 99) && (free_entries() > place);
        checks++;
        if (room[s] !== want) fail($sformatf("room[%0d] is %b, expected %b", s, room[s], want));
      end

      // abort hit seen one cycle after the write
      if (expect_hit_valid) begin
        checks++;
        if (abort_hit !== expect_hit)
          fail($sformatf("abort_hit %b, expected %b", abort_hit, expect_hit));
      end
      expect_hit_valid = 0;

      if (reject_if.valid) posting[reject_if.slot] = 1'b1;
      if (job_if.valid) posting[job_if.slot] = 1'b1;
      if (job_decided) closing[job_slot] = 1'b1;

      // abort: live means allocated and status not decided, and a result or a
      // decided pulse in this cycle wins
      if (abort_valid) begin
        hit = 0;
        foreach (queue[i]) begin
          if (queue[i].seq == abort_seq && !queue[i].decided && !queue[i].closed &&
              !posting[queue[i].seq[JobSlotW-1:0]] && !closing[queue[i].seq[JobSlotW-1:0]]) begin
            hit = 1;
            queue[i].aborted = 1;
          end
        end
        if (alloc && next_seq == abort_seq) hit = 1;
        expect_hit_valid = 1;
        expect_hit = hit;
        if (hit) hits++;
        else misses++;
      end

      // decided pulse of the running job
      if (job_decided) begin
        checks++;
        if (!running) fail("decided pulse without a running job");
        foreach (queue[i]) begin
          if (queue[i].started && !queue[i].decided && queue[i].seq[JobSlotW-1:0] == job_slot) begin
            queue[i].closed = 1;
          end
        end
      end

      // results
      if (reject_if.valid || job_if.valid) begin
        foreach (queue[i]) begin
          if (reject_if.valid && queue[i].seq[JobSlotW-1:0] == reject_if.slot) begin
            queue[i].decided = 1;
            queue[i].result  = reject_if.result;
          end
          if (job_if.valid && queue[i].seq[JobSlotW-1:0] == job_if.slot) begin
            queue[i].decided = 1;
            queue[i].result  = job_if.result;
            if (queue[i].started) running = 0;
          end
        end
      end

      // allocation
      if (alloc) begin
        entry_t e;
        e.seq = next_seq;
        e.decided = 0;
        e.started = 0;
        e.closed = 0;
        e.aborted = (abort_valid && abort_seq == next_seq);
        e.result = '0;
        queue.push_back(e);
        checks++;
        if (queue.size() > JobSlots) fail("more than four entries allocated");
      end

      // record leaves: oldest, decided, at the ring tail, into a free ring entry
      if (record_if.valid && record_if.ready) begin
        int unsigned index;
        logic [AxiDataW-1:0] want;
        bit phase;
        index = written % ring_entries;
        phase = ((written / ring_entries) % 2) == 0;
        checks++;
        if (queue.size() == 0 || !queue[0].decided) begin
          fail("record with no decided oldest entry");
        end else begin
          want = record_beat(queue[0].result, phase);
          if (record_if.data !== want) begin
            fail($sformatf(
                 "record of seq %0d: %h, expected %h",
                 queue[0].seq,
                 record_if.data[191:0],
                 want[191:0]
                 ));
          end
          if (record_if.addr !== CplBase + 64'(index) * 64) begin
            fail($sformatf("record address %h, expected index %0d", record_if.addr, index));
          end
          if (written - consumed >= ring_entries - 1) begin
            fail($sformatf(
                 "record of seq %0d overwrites unread record at index %0d", queue[0].seq, index));
          end
          ring_seq[index]   = queue[0].seq;
          ring_phase[index] = phase;
          records_seen++;
        end
        in_flight = 1;
      end

      if (record_if.done) begin
        if (!in_flight) fail("record done without a record in flight");
        if (queue[0].result.status != StatusOk) error_records++;
        void'(queue.pop_front());
        written++;
        in_flight = 0;
      end

    end
  end

  // ---------------------------------------------------------------------------
  // WRITE MASTER MODEL
  // ---------------------------------------------------------------------------
  initial begin
    record_if.ready = 1'b0;
    record_if.done = 1'b0;
    record_if.done_resp = RespOkay;
    forever begin
      @(negedge clk);
      record_if.done  = 1'b0;
      record_if.ready = ($urandom_range(0, 2) == 0);
      @(posedge clk);
      if (record_if.valid && record_if.ready) begin
        @(negedge clk);
        record_if.ready = 1'b0;
        repeat ($urandom_range(0, 12)) @(negedge clk);
        record_if.done = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SOFTWARE MODEL
  // ---------------------------------------------------------------------------
  // Reads the record at CPL_HEAD once its phase shows it is new, checks the
  // sequence order, and returns the entry.
  initial begin
    cpl_head = '0;
    forever begin
      @(negedge clk);
      if (rst_n && !software_paused && $urandom_range(0, 3) == 0) begin
        int unsigned index;
        bit phase;
        index = consumed % ring_entries;
        phase = ((consumed / ring_entries) % 2) == 0;
        if (ring_seq.exists(index) && ring_phase[index] == phase && consumed < written) begin
          checks++;
          if (ring_seq[index] != 32'(consumed)) begin
            fail(
                $sformatf(
                "software read seq %0d at index %0d, expected %0d", ring_seq[index], index, consumed
                ));
          end
          consumed++;
          cpl_head = 16'(consumed % ring_entries);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DRIVER MERGE
  // ---------------------------------------------------------------------------
  // Directed cases and the random processes drive their own copies, and a
  // directed drive wins.
  logic                       rnd_reject_valid = 1'b0;
  logic        [JobSlotW-1:0] rnd_reject_slot;
  job_result_t                rnd_reject_result;
  logic                       rnd_job_valid = 1'b0;
  logic        [JobSlotW-1:0] rnd_job_slot;
  job_result_t                rnd_job_result;
  logic                       rnd_abort_valid = 1'b0;
  logic        [        31:0] rnd_abort_seq;
  logic                       dir_reject_valid = 1'b0;
  logic        [JobSlotW-1:0] dir_reject_slot;
  job_result_t                dir_reject_result;
  logic                       dir_job_valid = 1'b0;
  logic        [JobSlotW-1:0] dir_job_slot;
  job_result_t                dir_job_result;
  logic                       dir_abort_valid = 1'b0;
  logic        [        31:0] dir_abort_seq;
  logic                       rnd_decided = 1'b0;
  logic                       dir_decided = 1'b0;

  always_comb begin
    reject_if.valid  = dir_reject_valid || rnd_reject_valid;
    reject_if.slot   = dir_reject_valid ? dir_reject_slot : rnd_reject_slot;
    reject_if.result = dir_reject_valid ? dir_reject_result : rnd_reject_result;
    job_if.valid     = dir_job_valid || rnd_job_valid;
    job_if.slot      = dir_job_valid ? dir_job_slot : rnd_job_slot;
    job_if.result    = dir_job_valid ? dir_job_result : rnd_job_result;
    abort_valid      = dir_abort_valid || rnd_abort_valid;
    abort_seq        = dir_abort_valid ? dir_abort_seq : rnd_abort_seq;
    job_decided      = dir_decided || rnd_decided;
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic job_result_t make_result(logic [31:0] seq, bit reject);
    job_result_t r;
    r = '0;
    r.seq = seq;
    r.ring_index = seq[15:0];
    r.tag = $urandom;
    if (reject) begin
      if ($urandom_range(0, 1) == 0) begin
        r.status = StatusDescInvalid;
        r.detail = 8'($urandom_range(1, 14));
      end else begin
        r.status = StatusDescReadError;
        r.detail = 8'($urandom_range(1, 4));
      end
    end else begin
      r.status = status_e'($urandom_range(0, 7));
      r.masked_neighbors = 16'($urandom);
      r.masked_rows = $urandom;
      r.no_context_mask = 16'($urandom);
    end
    return r;
  endfunction

  bit allow_alloc = 1;
  bit allow_results = 1;
  bit allow_start = 1;

  // fetch: one allocation whenever an entry is free
  always @(negedge clk) begin
    alloc = rst_n && allow_alloc && alloc_ready && job_pending && ($urandom_range(0, 2) == 0);
  end

  // sequencer: starts the oldest fetched job once it has room, posts results
  // out of order on both result ports
  initial begin
    job_start = 1'b0;
    job_slot = '0;
    rnd_reject_valid = 1'b0;
    rnd_job_valid = 1'b0;
    forever begin
      @(negedge clk);
      job_start = 1'b0;
      rnd_reject_valid = 1'b0;
      rnd_job_valid = 1'b0;
      rnd_decided = 1'b0;
      if (rst_n) begin
        // start
        if (allow_start && !running) begin
          foreach (queue[i]) begin
            if (!queue[i].decided && !queue[i].started) begin
              if (room[queue[i].seq[JobSlotW-1:0]] && $urandom_range(0, 1) == 0) begin
                job_start = 1'b1;
                job_slot = queue[i].seq[JobSlotW-1:0];
                queue[i].started = 1;
                running = 1;
              end
              break;
            end
          end
        end
        if (allow_results && !job_start) begin
          // reject of any fetched job not started
          foreach (queue[i]) begin
            if (!queue[i].decided && !queue[i].started && $urandom_range(0, 5) == 0) begin
              rnd_reject_valid  = 1'b1;
              rnd_reject_slot   = queue[i].seq[JobSlotW-1:0];
              rnd_reject_result = make_result(queue[i].seq, 1);
              break;
            end
          end
          // the running job's status is decided some cycles before its result
          foreach (queue[i]) begin
            if (!queue[i].decided && queue[i].started && !queue[i].closed && $urandom_range(
                    0, 5
                ) == 0) begin
              rnd_decided = 1'b1;
              break;
            end
          end
          // result of the running job
          foreach (queue[i]) begin
            if (!queue[i].decided && queue[i].started && queue[i].closed && $urandom_range(
                    0, 3
                ) == 0 &&
                    !(rnd_reject_valid && rnd_reject_slot == queue[i].seq[JobSlotW-1:0])) begin
              rnd_job_valid  = 1'b1;
              rnd_job_slot   = queue[i].seq[JobSlotW-1:0];
              rnd_job_result = make_result(queue[i].seq, 0);
              if (queue[i].aborted) rnd_job_result.status = StatusAborted;
              break;
            end
          end
        end
      end
    end
  end

  // aborts: live, decided, retired and future numbers
  bit allow_random_abort = 1;
  initial begin
    rnd_abort_valid = 1'b0;
    rnd_abort_seq   = '0;
    forever begin
      @(negedge clk);
      rnd_abort_valid = 1'b0;
      if (rst_n && allow_random_abort && $urandom_range(0, 40) == 0) begin
        rnd_abort_valid = 1'b1;
        unique case ($urandom_range(
            0, 3
        ))
          0: rnd_abort_seq = (queue.size() != 0) ? queue[$urandom_range(0, queue.size()-1)].seq : 0;
          1: rnd_abort_seq = (written != 0) ? $urandom_range(0, written - 1) : 0;
          2: rnd_abort_seq = next_seq;
          default: rnd_abort_seq = next_seq + $urandom_range(1, 5);
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DIRECTED CASES
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic enable_rings(logic [4:0] size);
    @(negedge clk);
    ctrl_enable = 1'b0;
    wait_cycles(2);
    cpl_size = size;
    ring_entries = 1 << size;
    ctrl_enable = 1'b1;
    enable_set = 1'b1;
    @(negedge clk);
    enable_set  = 1'b0;
    allow_alloc = 1;
  endtask

  task automatic drain_all();
    allow_alloc = 0;
    software_paused = 0;
    while (queue.size() != 0 || in_flight) @(negedge clk);
    wait_cycles(5);
  endtask

  // Software stops reading. The ring fills, and further records, rejects and
  // aborted-before-start jobs included, wait in the queue.
  task automatic full_ring_holds();
    int unsigned seen_before;
    software_paused = 1;
    allow_start = 0;
    allow_results = 0;
    allow_random_abort = 0;
    wait_cycles(2);
    // fill the ring with decided jobs
    while (written < consumed + ring_entries - 1) begin
      allow_results = 1;
      allow_start   = 1;
      @(negedge clk);
    end
    allow_results = 0;
    allow_start   = 0;
    while (queue.size() < JobSlots) @(negedge clk);
    allow_alloc = 0;
    wait_cycles(3);
    // reject, abort before start, reject, abort: all decided, none written
    for (int i = 0; i < queue.size(); i++) begin
      if (!queue[i].decided && queue[i].started) begin
        @(negedge clk);
        if (!queue[i].closed) begin
          dir_decided = 1'b1;
          @(negedge clk);
          dir_decided = 1'b0;
        end
        dir_job_valid  = 1'b1;
        dir_job_slot   = queue[i].seq[JobSlotW-1:0];
        dir_job_result = make_result(queue[i].seq, 0);
        if (queue[i].aborted) dir_job_result.status = StatusAborted;
        @(negedge clk);
        dir_job_valid = 1'b0;
      end else if (!queue[i].decided) begin
        @(negedge clk);
        if (i % 2 == 0) begin
          dir_abort_valid = 1'b1;
          dir_abort_seq   = queue[i].seq;
          @(negedge clk);
          dir_abort_valid = 1'b0;
          checks++;
          if (!abort_mask[queue[i].seq[JobSlotW-1:0]]) fail("abort_mask not set for a fetched job");
          dir_job_valid = 1'b1;
          dir_job_slot = queue[i].seq[JobSlotW-1:0];
          dir_job_result = make_result(queue[i].seq, 0);
          dir_job_result.status = StatusAborted;
        end else begin
          dir_reject_valid  = 1'b1;
          dir_reject_slot   = queue[i].seq[JobSlotW-1:0];
          dir_reject_result = make_result(queue[i].seq, 1);
        end
        @(negedge clk);
        dir_job_valid = 1'b0;
        dir_reject_valid = 1'b0;
      end
    end
    seen_before = records_seen;
    wait_cycles(300);
    checks++;
    if (records_seen != seen_before) fail("record written into a full ring");
    if (!cpl_full) fail("STATUS.CPL_FULL clear with a full ring and a decided record");
    if (room != '0) fail("room while the ring is full");
    software_paused = 0;
    allow_alloc = 1;
    allow_results = 1;
    allow_start = 1;
    allow_random_abort = 1;
    wait_cycles(500);
  endtask

  // An abort in the same cycle as the job's result misses, and an abort of a
  // running job hits.
  task automatic abort_races();
    for (int n = 0; n < 20; n++) begin
      logic [31:0] target;
      bit found;
      bit closed;
      allow_results = 0;
      allow_random_abort = 0;
      // let a result posted by the random process in this cycle land first
      @(negedge clk);
      while (!running) @(negedge clk);
      found = 0;
      foreach (queue[i]) begin
        if (queue[i].started && !queue[i].decided) begin
          target = queue[i].seq;
          found  = 1;
          closed = queue[i].closed;
          break;
        end
      end
      if (found && (closed || n % 2 == 1)) begin
        // ended normally: the status is decided first, and a later abort
        // misses and leaves the record's status as posted
        if (!closed) begin
          @(negedge clk);
          dir_decided = 1'b1;
          @(negedge clk);
          dir_decided = 1'b0;
        end
        @(negedge clk);
        dir_abort_valid = 1'b1;
        dir_abort_seq   = target;
        @(negedge clk);
        dir_abort_valid = 1'b0;
        @(posedge clk);
        checks++;
        if (abort_hit !== 1'b0) fail("abort after the status was decided hit");
        if (abort_mask[target[JobSlotW-1:0]]) fail("abort_mask set for a decided job");
        @(negedge clk);
        dir_job_valid = 1'b1;
        dir_job_slot = target[JobSlotW-1:0];
        dir_job_result = make_result(target, 0);
        dir_job_result.status = StatusNoContext;
        @(negedge clk);
        dir_job_valid = 1'b0;
      end else if (found) begin
        // abort of the running job: hit
        @(negedge clk);
        dir_abort_valid = 1'b1;
        dir_abort_seq   = target;
        @(negedge clk);
        dir_abort_valid = 1'b0;
        @(posedge clk);
        checks++;
        if (abort_hit !== 1'b1) fail("abort of the running job missed");
        if (!abort_mask[target[JobSlotW-1:0]]) fail("abort_mask not set for the running job");
        // a second abort in the cycle the status is decided: miss
        @(negedge clk);
        dir_abort_valid = 1'b1;
        dir_abort_seq   = target;
        dir_decided     = 1'b1;
        @(negedge clk);
        dir_abort_valid = 1'b0;
        dir_decided     = 1'b0;
        @(posedge clk);
        checks++;
        if (abort_hit !== 1'b0) fail("abort in the decided cycle hit");
        // decided, result not yet posted: miss
        @(negedge clk);
        dir_abort_valid = 1'b1;
        dir_abort_seq   = target;
        @(negedge clk);
        dir_abort_valid = 1'b0;
        @(posedge clk);
        checks++;
        if (abort_hit !== 1'b0) fail("abort of a decided job before its result hit");
        // a further abort racing the result: miss
        @(negedge clk);
        dir_abort_valid = 1'b1;
        dir_abort_seq = target;
        dir_job_valid = 1'b1;
        dir_job_slot = target[JobSlotW-1:0];
        dir_job_result = make_result(target, 0);
        dir_job_result.status = StatusAborted;
        @(negedge clk);
        dir_abort_valid = 1'b0;
        dir_job_valid   = 1'b0;
        @(posedge clk);
        checks++;
        if (abort_hit !== 1'b0) fail("abort racing a result hit");
        // the same number once decided: miss
        @(negedge clk);
        dir_abort_valid = 1'b1;
        dir_abort_seq   = target;
        @(negedge clk);
        dir_abort_valid = 1'b0;
        @(posedge clk);
        checks++;
        if (abort_hit !== 1'b0) fail("abort of a decided job hit");
      end
      allow_results = 1;
      allow_random_abort = 1;
      wait_cycles($urandom_range(0, 30));
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    ctrl_enable = 1'b0;
    enable_set = 1'b0;
    cpl_size = 5'd1;
    ring_entries = 2;
    wait_cycles(4);
    rst_n = 1'b1;
    @(negedge clk);

    // smallest ring, many wraps of the phase bit
    enable_rings(5'd1);
    wait_cycles(6000);
    drain_all();
    $display("size 2: %0d records", written);

    // each run restarts the ring, so the model counts from zero
    for (int size = 2; size <= 3; size++) begin
      queue.delete();
      ring_seq.delete();
      ring_phase.delete();
      written  = 0;
      consumed = 0;
      cpl_head = '0;
      enable_rings(5'(size));
      wait_cycles(200);
      full_ring_holds();
      abort_races();
      wait_cycles(8000);
      full_ring_holds();
      drain_all();
      $display("size %0d: %0d records", 1 << size, written);
    end

    checks++;
    if (cnt_jobs == 0 || irq_status[0] !== 1'b1) fail("no completion counted or interrupt set");
    if (error_records != 0 && irq_status[1] !== 1'b1) fail("error interrupt not set");
    $display("aborts: %0d hits, %0d misses", hits, misses);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
