// Ring order, fetch-ahead limit and read errors of gxa_desc_fetch with gxa_ring_ctrl.
module tb_desc_fetch;
  import gxa_pkg::*;

  localparam int unsigned WatchdogCycles = 300000;
  localparam logic [63:0] JobBase = 64'h0000_8000_0000_1f80;
  localparam int unsigned Descriptors = 1500;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                      ctrl_enable;
  logic                      enable_set;
  logic    [            4:0] job_size;
  logic    [           15:0] job_tail;
  logic                      job_pending;
  logic    [           63:0] job_desc_addr;
  logic    [           15:0] job_ring_index;
  logic    [           31:0] next_seq;
  logic                      job_fetch;
  logic                      alloc_ready;
  logic                      alloc;
  logic    [           31:0] alloc_seq;
  logic                      desc_timeout_valid;
  rd_tag_t                   desc_timeout_tag;
  logic                      desc_valid;
  logic                      desc_ready;
  logic    [DescBytes*8-1:0] desc_bytes;
  logic    [           31:0] desc_seq;
  logic    [   JobSlotW-1:0] desc_slot;
  logic    [           15:0] desc_ring_index;
  logic                      desc_read_error;
  logic    [            7:0] desc_read_detail;
  logic                      desc_retire;
  logic    [           15:0] job_head;

  gxa_rd_req_if rd_req ();
  gxa_rd_beat_if rd_beat ();

  gxa_ring_ctrl u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_enable    (ctrl_enable),
      .enable_set     (enable_set),
      .job_base       (JobBase),
      .job_size       (job_size),
      .job_tail       (job_tail),
      .cpl_base       (64'h0),
      .cpl_size       (5'd4),
      .cpl_head       (16'h0),
      .job_pending    (job_pending),
      .job_desc_addr  (job_desc_addr),
      .job_ring_index (job_ring_index),
      .next_seq       (next_seq),
      .job_fetch      (job_fetch),
      .cpl_advance    (1'b0),
      .cpl_record_addr(),
      .cpl_phase      (),
      .cpl_free       (),
      .job_head       (job_head),
      .cpl_tail       ()
  );

  gxa_desc_fetch u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_pending       (job_pending),
      .job_desc_addr     (job_desc_addr),
      .job_ring_index    (job_ring_index),
      .next_seq          (next_seq),
      .job_fetch         (job_fetch),
      .alloc_ready       (alloc_ready),
      .alloc             (alloc),
      .alloc_seq         (alloc_seq),
      .rd_req            (rd_req),
      .rd_beat           (rd_beat),
      .desc_timeout_valid(desc_timeout_valid),
      .desc_timeout_tag  (desc_timeout_tag),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc_bytes        (desc_bytes),
      .desc_seq          (desc_seq),
      .desc_slot         (desc_slot),
      .desc_ring_index   (desc_ring_index),
      .desc_read_error   (desc_read_error),
      .desc_read_detail  (desc_read_detail),
      .desc_retire       (desc_retire)
  );

  gxa_handshake_chk #(
      .Width($bits(rd_req_t))
  ) u_req_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rd_req.valid),
      .ready  (rd_req.ready),
      .payload(rd_req.req)
  );

  // ---------------------------------------------------------------------------
  // MEMORY AND FATES
  // ---------------------------------------------------------------------------
  // Descriptor contents follow from the sequence number, so the consumer can
  // check every byte without a copy of the ring.
  function automatic logic [AxiDataW-1:0] beat_of(logic [31:0] seq, int unsigned beat);
    logic [AxiDataW-1:0] data;
    for (int w = 0; w < AxiDataW / 32; w++)
    data[w*32+:32] = {seq[15:0], 8'(beat), 8'(w)} ^ 32'h5a5a_0000;
    return data;
  endfunction

  typedef enum int {
    FateGood,
    FateSlverr,
    FateDecerr,
    FatePoison,
    FateTimeout
  } fate_e;

  typedef struct {
    fate_e       fate;
    int unsigned bad_beat;     // beat with the error, or beats sent before a timeout
    logic [1:0]  poison_resp;  // response of a poisoned beat
  } plan_t;

  plan_t plans[logic [31:0]];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cycles = 0;
  int unsigned fetched = 0;  // requests taken by the port
  int unsigned delivered = 0;  // descriptors taken by the consumer
  int unsigned posted = 0;  // descriptors software placed in the ring
  int unsigned ahead_max = 0;
  int unsigned entries_used = 0;  // completion entries held
  int unsigned fate_seen[5] = '{0, 0, 0, 0, 0};
  bit consumer_stalled = 0;
  bit enable_tested = 0;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  function automatic plan_t plan_for(logic [31:0] seq);
    plan_t p;
    int unsigned roll;
    roll = $urandom_range(0, 99);
    p.bad_beat = $urandom_range(0, 1);
    p.poison_resp = ($urandom_range(0, 3) == 0) ? RespSlverr : RespOkay;
    if (roll < 70) p.fate = FateGood;
    else if (roll < 77) p.fate = FateSlverr;
    else if (roll < 84) p.fate = FateDecerr;
    else if (roll < 92) p.fate = FatePoison;
    else p.fate = FateTimeout;
    return p;
  endfunction

  function automatic logic [7:0] expected_detail(plan_t p);
    unique case (p.fate)
      FateSlverr: return DetailReadSlverr;
      FateDecerr: return DetailReadDecerr;
      FatePoison: return (p.poison_resp == RespSlverr) ? DetailReadSlverr : DetailReadPoison;
      FateTimeout: return DetailReadTimeout;
      default: return 8'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // READ PORT MODEL
  // ---------------------------------------------------------------------------
  // Bursts are answered in issue order after a random latency. A timed-out
  // burst sends at most its first beat and is then named by the timeout.
  rd_req_t accepted[$];
  int unsigned issued_total = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("TEST FAILED watchdog after %0d cycles: fetched %0d, delivered %0d", cycles,
               fetched, delivered);
      $finish;
    end
    if (rst_n && rd_req.valid && rd_req.ready) begin
      logic [31:0] seq;
      seq = 32'(fetched);
      checks++;
      if (rd_req.req.addr !== JobBase + 64'((fetched % (1 << job_size)) * 128)) begin
        fail($sformatf("fetch %0d at %h, out of ring order", fetched, rd_req.req.addr));
      end
      if (rd_req.req.len !== 2'd1 || rd_req.req.tag.client !== ClientDesc ||
          rd_req.req.tag.slot !== seq[JobSlotW-1:0]) begin
        fail($sformatf("fetch %0d: length, client or slot wrong", fetched));
      end
      if (fetched >= posted) fail("fetch beyond the doorbell");
      plans[seq] = plan_for(seq);
      accepted.push_back(rd_req.req);
      fetched++;
    end
  end

  initial begin
    rd_req.ready = 1'b0;
    forever begin
      @(negedge clk);
      rd_req.ready = rst_n && ($urandom_range(0, 2) != 0);
    end
  end

  initial begin
    rd_beat.valid = 1'b0;
    rd_beat.beat = '0;
    desc_timeout_valid = 1'b0;
    desc_timeout_tag = '0;
    forever begin
      @(negedge clk);
      if (accepted.size() != 0) begin
        rd_req_t req;
        plan_t p;
        logic [31:0] seq;
        req = accepted.pop_front();
        seq = issued_total;
        issued_total++;
        p = plans[seq];
        fate_seen[p.fate]++;
        repeat ($urandom_range(0, 20)) @(negedge clk);
        for (int beat = 0; beat < 2; beat++) begin
          if (p.fate == FateTimeout && beat >= p.bad_beat) break;
          rd_beat.valid = 1'b1;
          rd_beat.beat.data = beat_of(seq, beat);
          rd_beat.beat.tag = req.tag;
          rd_beat.beat.beat = 2'(beat);
          rd_beat.beat.last = (beat == 1);
          rd_beat.beat.resp = RespOkay;
          rd_beat.beat.poison = 1'b0;
          if (beat == p.bad_beat || (beat == 1 && p.bad_beat == 0 && $urandom_range(
                  0, 1
              ) == 0)) begin
            // a second bad beat after the first must not change the detail
            unique case (p.fate)
              FateSlverr: rd_beat.beat.resp = (beat == p.bad_beat) ? RespSlverr : RespDecerr;
              FateDecerr: rd_beat.beat.resp = (beat == p.bad_beat) ? RespDecerr : RespSlverr;
              FatePoison: begin
                rd_beat.beat.poison = 1'b1;
                rd_beat.beat.resp   = (beat == p.bad_beat) ? p.poison_resp : RespOkay;
              end
              default: ;
            endcase
          end
          do @(posedge clk); while (!rd_beat.ready);
          @(negedge clk);
          rd_beat.valid = 1'b0;
          repeat ($urandom_range(0, 3)) @(negedge clk);
        end
        if (p.fate == FateTimeout) begin
          repeat ($urandom_range(1, 30)) @(negedge clk);
          desc_timeout_valid = 1'b1;
          desc_timeout_tag   = req.tag;
          @(negedge clk);
          desc_timeout_valid = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONSUMER AND COMPLETION ENTRIES
  // ---------------------------------------------------------------------------
  // Stands in for the check and the sequencer: takes a descriptor only now and
  // then, so the fetch reaches its limit of two ahead.
  initial begin
    desc_ready = 1'b0;
    forever begin
      @(negedge clk);
      desc_ready = !consumer_stalled && ($urandom_range(0, 9) == 0);
    end
  end

  assign desc_retire = desc_valid && desc_ready;
  assign alloc_ready = entries_used < JobSlots;

  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned ahead;
      if (alloc) begin
        checks++;
        if (!alloc_ready) fail("allocation without a free completion entry");
        if (alloc_seq !== next_seq || !job_fetch) fail("alloc and job_fetch disagree");
        entries_used++;
      end
      if (job_fetch && !alloc) fail("job_fetch without alloc");

      if (desc_valid && desc_ready) begin
        plan_t p;
        logic [31:0] seq;
        seq = delivered;
        p   = plans[seq];
        checks++;
        if (desc_seq !== seq || desc_slot !== seq[JobSlotW-1:0] ||
            desc_ring_index !== 16'(seq % (1 << job_size))) begin
          fail($sformatf(
               "descriptor %0d delivered as seq %0d index %0d", seq, desc_seq, desc_ring_index));
        end
        if (desc_read_error !== (p.fate != FateGood) || desc_read_detail !== expected_detail(
                p
            )) begin
          fail($sformatf(
               "descriptor %0d: error %b detail %0d, expected fate %s detail %0d",
               seq,
               desc_read_error,
               desc_read_detail,
               p.fate.name(),
               expected_detail(
                   p
               )
               ));
        end
        if (p.fate == FateGood && desc_bytes !== {beat_of(seq, 1), beat_of(seq, 0)}) begin
          fail($sformatf("descriptor %0d: bytes wrong", seq));
        end
        delivered++;
      end

      // fetched ahead: fetch decisions not yet retired by the consumer
      ahead = u_ring.next_seq - delivered;
      if (ahead > ahead_max) ahead_max = ahead;
      checks++;
      if (ahead > 2) fail($sformatf("%0d descriptors fetched ahead", ahead));
    end
  end

  // completion entries leave some time after their descriptor
  initial begin
    forever begin
      @(negedge clk);
      if (entries_used > (u_ring.next_seq - delivered) && $urandom_range(0, 4) == 0) entries_used--;
    end
  end

  // ---------------------------------------------------------------------------
  // SOFTWARE
  // ---------------------------------------------------------------------------
  initial begin
    ctrl_enable = 1'b0;
    enable_set = 1'b0;
    job_size = 5'd3;
    job_tail = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    ctrl_enable = 1'b1;
    enable_set  = 1'b1;
    @(negedge clk);
    enable_set = 1'b0;

    while (delivered < Descriptors) begin
      @(negedge clk);
      // post up to a full ring ahead of the fetch
      if (posted < Descriptors && posted - u_ring.next_seq < (1 << job_size) - 1 && $urandom_range(
              0, 3
          ) == 0) begin
        posted++;
        job_tail = 16'(posted % (1 << job_size));
      end
      // clearing ENABLE stops new fetches, fetched descriptors still arrive
      if (posted == 700 && !enable_tested) begin
        int unsigned seen;
        enable_tested = 1;
        ctrl_enable   = 1'b0;
        @(negedge clk);
        seen = u_ring.next_seq;
        repeat (300) @(negedge clk);
        checks++;
        if (u_ring.next_seq != seen) fail("fetch while ENABLE is clear");
        if (delivered != seen) fail("fetched descriptors held while ENABLE is clear");
        ctrl_enable = 1'b1;
      end
    end
    repeat (20) @(negedge clk);
    checks++;
    if (ahead_max != 2) fail($sformatf("fetch-ahead limit never reached (max %0d)", ahead_max));
    foreach (fate_seen[f]) begin
      if (fate_seen[f] == 0) fail($sformatf("no descriptor with fate %0d", f));
    end
    $display(
        "descriptors %0d, most ahead %0d, fates good %0d slverr %0d decerr %0d poison %0d timeout %0d",
        delivered, ahead_max, fate_seen[0], fate_seen[1], fate_seen[2], fate_seen[3], fate_seen[4]);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
