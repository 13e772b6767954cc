// Output bound, burst shape, B tracking and record order of gxa_write_master against an AXI4 slave model.
module tb_write_master;
  import gxa_pkg::*;

  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned Jobs = 120;
  localparam logic [63:0] CplBase = 64'h0000_c000_0000_0000;
  localparam logic [63:0] OutRegion = 64'h0000_0010_0000_0000;  // job j at OutRegion + j x 64 KiB

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                 awvalid;
  logic                 awready;
  logic  [         5:0] awid;
  logic  [        63:0] awaddr;
  logic  [         7:0] awlen;
  logic  [         2:0] awsize;
  logic  [         1:0] awburst;
  logic  [         3:0] awcache;
  logic  [         2:0] awprot;
  logic                 wvalid;
  logic                 wready;
  logic  [       511:0] wdata;
  logic  [        63:0] wstrb;
  logic                 wlast;
  logic                 bvalid;
  logic                 bready;
  logic  [         1:0] bresp;
  logic                 job_start;
  desc_t                job_desc;
  logic  [JobSlotW-1:0] job_slot;
  logic                 flush;
  logic                 writes_done;
  logic                 write_error;
  logic  [         1:0] write_error_resp;
  logic                 idle;
  logic  [        31:0] cnt_dropped_writes;

  gxa_out_if out_if ();
  gxa_record_if record_if ();

  gxa_write_master u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_awvalid     (awvalid),
      .m_axi_awready     (awready),
      .m_axi_awid        (awid),
      .m_axi_awaddr      (awaddr),
      .m_axi_awlen       (awlen),
      .m_axi_awsize      (awsize),
      .m_axi_awburst     (awburst),
      .m_axi_awcache     (awcache),
      .m_axi_awprot      (awprot),
      .m_axi_wvalid      (wvalid),
      .m_axi_wready      (wready),
      .m_axi_wdata       (wdata),
      .m_axi_wstrb       (wstrb),
      .m_axi_wlast       (wlast),
      .m_axi_bvalid      (bvalid),
      .m_axi_bready      (bready),
      .m_axi_bid         (6'd0),
      .m_axi_bresp       (bresp),
      .out               (out_if),
      .record            (record_if),
      .job_start         (job_start),
      .job_desc          (job_desc),
      .job_slot          (job_slot),
      .flush             (flush),
      .writes_done       (writes_done),
      .write_error       (write_error),
      .write_error_resp  (write_error_resp),
      .idle              (idle),
      .cnt_dropped_writes(cnt_dropped_writes)
  );

  gxa_handshake_chk #(
      .Width(2 + AxiAddrW + AxiDataW + 1)
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (out_if.valid),
      .ready  (out_if.ready),
      .payload({out_if.slot, out_if.addr, out_if.data, out_if.job_last})
  );

  // ---------------------------------------------------------------------------
  // JOBS
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [63:0] base;
    logic [63:0] size;
    int unsigned inside_beats;
    bit          flushed;
    bit          early_record;
    int unsigned outside_sent;          // out-of-buffer beats handed over
    int unsigned outside_before_flush;
    bit          error_seen;            // an error B for one of its data bursts
    logic [1:0]  first_error;
    int unsigned bursts_open;           // data bursts without B yet
  } job_t;

  job_t jobs[Jobs];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;
  int unsigned written[logic [63:0]];  // data beats written, by address
  int unsigned records_written = 0;
  int unsigned records_done = 0;
  int unsigned bursts = 0;
  int unsigned split_at_page = 0;
  int unsigned error_bursts = 0;
  int unsigned burst_lengths[17] = '{default: 0};
  int unsigned current_job = 0;
  bit flushing = 0;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  function automatic logic [511:0] data_of(int unsigned job, logic [63:0] addr);
    logic [511:0] d;
    for (int w = 0; w < 16; w++) d[w*32+:32] = {8'(job), addr[29:6]} ^ 32'(w * 32'h0101_0101);
    return d;
  endfunction

  function automatic int job_of(logic [63:0] addr);
    if (addr < OutRegion) return -1;
    return int'((addr - OutRegion) >> 16);
  endfunction

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("TEST FAILED watchdog after %0d cycles, job %0d", cycles, current_job);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4 SLAVE MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [63:0] addr;
    int unsigned beats;
    int          job;    // -1 for a record
    logic [1:0]  resp;
  } burst_t;

  bit                aw_hold = 0;
  int unsigned       aw_after_flush = 0;
  burst_t            aw_queue           [$];
  logic        [1:0] expected_done_resp [$];
  burst_t            b_queue            [$];
  int unsigned       w_beat = 0;

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    forever begin
      @(negedge clk);
      awready = rst_n && !aw_hold && ($urandom_range(0, 2) == 0);
      wready  = rst_n && aw_queue.size() != 0 && ($urandom_range(0, 3) != 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && awvalid && awready) begin
      burst_t b;
      checks++;
      if (awid !== 0 || awsize !== 3'd6 || awburst !== BurstIncr || awcache !== 4'b0011 ||
          awprot !== 3'd0) begin
        fail("AW attributes wrong");
      end
      if (awlen > 15) fail($sformatf("burst of %0d beats", awlen + 1));
      if (awaddr[5:0] != 0) fail("unaligned burst");
      if ((awaddr >> 12) != ((awaddr + 64'(awlen) * 64) >> 12))
        fail($sformatf("burst at %h crosses 4 KiB", awaddr));
      b.addr  = awaddr;
      b.beats = awlen + 1;
      b.job   = (awaddr >= CplBase) ? -1 : job_of(awaddr);
      if (flushing && b.job == int'(current_job)) aw_after_flush++;
      if (b.job >= 0) begin
        burst_lengths[b.beats]++;
        if ((awaddr + 64'(b.beats) * 64) % 4096 == 0) split_at_page++;
        jobs[b.job].bursts_open++;
        if (b.beats > 1 || $urandom_range(0, 1) == 0)
          b.resp = ($urandom_range(0, 19) == 0) ? RespSlverr : RespOkay;
        else b.resp = ($urandom_range(0, 9) == 0) ? RespDecerr : RespOkay;
      end else begin
        if (awlen != 0) fail("record burst longer than one beat");
        b.resp = ($urandom_range(0, 9) == 0) ? RespSlverr : RespOkay;
      end
      aw_queue.push_back(b);
      bursts++;
    end
  end

  // W beats follow their AW, the slave takes no W before its address
  always @(posedge clk) begin
    if (rst_n && wvalid && wready) begin
      burst_t b;
      logic [63:0] addr;
      checks++;
      if (wstrb !== '1) fail("partial strobes");
      if (aw_queue.size() == 0) begin
        fail("W beat before its AW in this model");
      end else begin
        b = aw_queue[0];
        addr = b.addr + 64'(w_beat) * 64;
        if (wlast !== (w_beat == b.beats - 1))
          fail($sformatf("WLAST wrong at beat %0d of %0d", w_beat, b.beats));
        if (b.job < 0) begin
          logic [31:0] seq;
          int unsigned job;
          seq = wdata[63:32];
          job = seq;
          records_written++;
          if (addr !== CplBase + 64'(job) * 64)
            fail($sformatf("record of job %0d at %h", job, addr));
          // every data write of the job is acknowledged before its record
          if (jobs[job].bursts_open != 0)
            fail($sformatf(
                 "record of job %0d with %0d data bursts unacknowledged", job, jobs[job].bursts_open
                 ));
          if (!jobs[job].flushed) begin
            for (int i = 0; i < jobs[job].inside_beats; i++) begin
              if (!written.exists(jobs[job].base + 64'(i) * 64)) begin
                fail($sformatf("record of job %0d before its beat %0d was written", job, i));
                break;
              end
            end
          end
        end else begin
          int j;
          j = job_of(addr);
          if (j != b.job) fail("burst runs into another job's buffer");
          if (addr < jobs[j].base || addr + 64 > jobs[j].base + jobs[j].size) begin
            fail($sformatf("write at %h outside buffer of job %0d", addr, j));
          end
          if (wdata !== data_of(j, addr)) fail($sformatf("data at %h wrong", addr));
          if (written.exists(addr)) fail($sformatf("beat at %h written twice", addr));
          written[addr] = 1;
        end
        w_beat++;
        if (w_beat == b.beats) begin
          w_beat = 0;
          void'(aw_queue.pop_front());
          b_queue.push_back(b);
        end
      end
    end
  end

  // B in order with random delays
  initial begin
    bvalid = 1'b0;
    bresp  = RespOkay;
    forever begin
      @(negedge clk);
      if (b_queue.size() != 0) begin
        burst_t b;
        b = b_queue.pop_front();
        repeat ($urandom_range(0, 15)) @(negedge clk);
        bvalid = 1'b1;
        bresp  = b.resp;
        do @(posedge clk); while (!bready);
        if (b.job >= 0) begin
          jobs[b.job].bursts_open--;
          if (b.resp[1]) error_bursts++;
          if (b.resp[1] && !jobs[b.job].error_seen) begin
            jobs[b.job].error_seen  = 1;
            jobs[b.job].first_error = b.resp;
          end
        end else begin
          expected_done_resp.push_back(b.resp);
        end
        @(negedge clk);
        bvalid = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && record_if.done) begin
      checks++;
      records_done++;
      if (expected_done_resp.size() == 0) fail("record done without its B");
      else if (record_if.done_resp !== expected_done_resp.pop_front())
        fail("record done_resp wrong");
    end
  end

  // ---------------------------------------------------------------------------
  // NORMALIZER MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [63:0] addr;
    bit          in_buffer;
  } beat_t;

  beat_t       plan             [$];
  bit          stop_sending = 0;
  int unsigned sent_after_flush;
  int unsigned gap_percent = 20;

  // Buffer beats in order with an occasional swapped pair, and beats outside
  // the buffer: just below, exactly at the end, straddling the end, unaligned
  // and far away.
  task automatic plan_job(int unsigned j);
    int unsigned n;
    beat_t b;
    plan.delete();
    n = jobs[j].inside_beats;
    for (int i = 0; i < n; i++) begin
      b.addr = jobs[j].base + 64'(i) * 64;
      b.in_buffer = 1;
      plan.push_back(b);
      if ($urandom_range(0, 19) == 0) begin
        b.in_buffer = 0;
        unique case ($urandom_range(
            0, 4
        ))
          0: b.addr = jobs[j].base - 64;
          1: b.addr = jobs[j].base + jobs[j].size;
          2: b.addr = jobs[j].base + jobs[j].size - 32;
          3: b.addr = jobs[j].base + 64'(i) * 64 + 16;
          default: b.addr = 64'h0000_0000_0001_0000;
        endcase
        if (b.addr == jobs[j].base + jobs[j].size - 32 && jobs[j].size % 64 == 32) begin
          b.addr = jobs[j].base + jobs[j].size - 32;
        end
        plan.push_back(b);
      end
    end
    for (int i = 0; i + 1 < plan.size(); i++) begin
      if ($urandom_range(0, 15) == 0) begin
        b = plan[i];
        plan[i] = plan[i+1];
        plan[i+1] = b;
      end
    end
    // the last beat of the job is sometimes one that gets dropped
    if ($urandom_range(0, 5) == 0) begin
      b.addr = jobs[j].base + jobs[j].size;
      b.in_buffer = 0;
      plan.push_back(b);
    end
  endtask

  task automatic send_job(int unsigned j);
    int unsigned idx;
    idx = 0;
    while (idx < plan.size()) begin
      if (stop_sending) begin
        // a beat or two may still come after the flush
        if (sent_after_flush >= 2 || $urandom_range(0, 1) == 0) break;
        sent_after_flush++;
      end
      @(negedge clk);
      // a long pause lets every B of the job return before its last beat
      if ((idx == 0 || $urandom_range(0, 39) == 0) && !stop_sending) begin
        out_if.valid = 1'b0;
        repeat ($urandom_range(0, 60)) @(negedge clk);
      end
      if (gap_percent != 0 && $urandom_range(0, 99) < gap_percent && !stop_sending) begin
        out_if.valid = 1'b0;
        continue;
      end
      out_if.valid = 1'b1;
      out_if.slot = JobSlotW'(j);
      out_if.addr = plan[idx].addr;
      out_if.data = data_of(j, plan[idx].addr);
      out_if.job_last = (idx == plan.size() - 1);
      do @(posedge clk); while (!out_if.ready);
      if (!plan[idx].in_buffer) begin
        jobs[j].outside_sent++;
        if (!flushing) jobs[j].outside_before_flush++;
      end
      idx++;
    end
    @(negedge clk);
    out_if.valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // RECORD SOURCE
  // ---------------------------------------------------------------------------
  int unsigned record_queue[$];

  initial begin
    record_if.valid = 1'b0;
    forever begin
      @(negedge clk);
      if (record_queue.size() != 0) begin
        job_result_t r;
        int unsigned j;
        j = record_queue.pop_front();
        r = '0;
        r.seq = j;
        r.tag = 32'hbeef_0000 | j;
        r.status = jobs[j].flushed ? StatusAborted : StatusOk;
        record_if.valid = 1'b1;
        record_if.addr = CplBase + 64'(j) * 64;
        record_if.data = record_beat(r, 1'b1);
        do @(posedge clk); while (!record_if.ready);
        @(negedge clk);
        record_if.valid = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCER MODEL
  // ---------------------------------------------------------------------------
  task automatic run_job(int unsigned j);
    int unsigned rows;
    rows = $urandom_range(1, 160);
    jobs[j].inside_beats = rows;
    jobs[j].size = 64'(rows) * 64 + (($urandom_range(0, 3) == 0) ? 32 : 0);
    // start near a page end so the buffer crosses 4 KiB lines
    jobs[j].base = OutRegion + 64'(j) * 64'h1_0000 + 64'h1000 - 64'($urandom_range(0, 40)) * 64;
    jobs[j].flushed = ($urandom_range(0, 6) == 0);
    jobs[j].early_record = !jobs[j].flushed && ($urandom_range(0, 3) == 0);
    plan_job(j);
    gap_percent = (j % 3 == 0) ? 0 : (j % 3 == 1) ? 5 : 40;

    @(negedge clk);
    job_start = 1'b1;
    job_slot = JobSlotW'(j);
    job_desc = '0;
    job_desc.out_base = jobs[j].base;
    job_desc.out_size = jobs[j].size;
    @(negedge clk);
    job_start = 1'b0;
    if (jobs[j].early_record) record_queue.push_back(j);

    stop_sending = 0;
    sent_after_flush = 0;
    fork
      send_job(j);
      if (jobs[j].flushed) begin
        // AW stalls before the flush, so closed bursts queue up behind it
        repeat ($urandom_range(5, 200)) @(negedge clk);
        aw_hold = 1;
        repeat (40) @(negedge clk);
        aw_after_flush = 0;
        flushing = 1;
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        stop_sending = 1;
        repeat (5) @(negedge clk);
        aw_hold = 0;
      end
    join

    if (jobs[j].flushed) begin
      do @(posedge clk); while (!idle || !flushing);
      repeat (30) @(posedge clk);
      flushing = 0;
      // only the burst already in the AW register may leave after the flush
      checks++;
      if (aw_after_flush > 1)
        fail($sformatf("job %0d: %0d bursts issued after its flush", j, aw_after_flush));
    end else begin
      do @(posedge clk); while (!writes_done);
      // everything of the job is written and acknowledged
      checks++;
      if (jobs[j].bursts_open != 0) fail($sformatf("writes_done for job %0d with bursts open", j));
      for (int i = 0; i < jobs[j].inside_beats; i++) begin
        if (!written.exists(jobs[j].base + 64'(i) * 64)) begin
          fail($sformatf("writes_done for job %0d before beat %0d", j, i));
          break;
        end
      end
      if (write_error !== jobs[j].error_seen ||
          (jobs[j].error_seen && write_error_resp !== jobs[j].first_error)) begin
        fail($sformatf(
             "job %0d: write_error %b/%0d, expected %b/%0d",
             j,
             write_error,
             write_error_resp,
             jobs[j].error_seen,
             jobs[j].first_error
             ));
      end
    end
    if (!jobs[j].early_record) record_queue.push_back(j);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned dropped_low;
    int unsigned dropped_high;
    rst_n = 1'b0;
    job_start = 1'b0;
    flush = 1'b0;
    job_slot = '0;
    job_desc = '0;
    out_if.valid = 1'b0;
    out_if.slot = '0;
    out_if.addr = '0;
    out_if.data = '0;
    out_if.job_last = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int j = 0; j < Jobs; j++) begin
      current_job = j;
      run_job(j);
    end
    while (records_done < Jobs) @(negedge clk);
    repeat (20) @(negedge clk);

    // dropped beats: exact for finished jobs, bounded for flushed ones
    dropped_low  = 0;
    dropped_high = 0;
    for (int j = 0; j < Jobs; j++) begin
      if (!jobs[j].flushed) begin
        dropped_low += jobs[j].outside_sent;
        dropped_high += jobs[j].outside_sent;
      end else begin
        dropped_high += jobs[j].outside_before_flush;
      end
    end
    checks++;
    if (cnt_dropped_writes < dropped_low || cnt_dropped_writes > dropped_high) begin
      fail($sformatf(
           "dropped count %0d, expected %0d to %0d", cnt_dropped_writes, dropped_low, dropped_high
           ));
    end
    if (records_written != Jobs) fail($sformatf("%0d records written", records_written));
    if (split_at_page == 0) fail("no burst ended at a 4 KiB line");
    if (error_bursts == 0) fail("no error response tried");
    if (burst_lengths[16] == 0) fail("no 16-beat burst");
    $display("data bursts by length: %p", burst_lengths);

    $display("jobs %0d, bursts %0d, ending at 4 KiB %0d, error bursts %0d, dropped %0d", Jobs,
             bursts, split_at_page, error_bursts, cnt_dropped_writes);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
