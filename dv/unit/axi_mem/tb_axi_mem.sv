// Self-test of the AXI memory model: ordering, interleaving, faults, stalls, windows and reset.
module tb_axi_mem;
  import gxa_axi_mem_pkg::*;

  localparam int Ports = 2;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam longint unsigned ReadBase = 64'h0000_0001_0000_0000;
  localparam longint unsigned WriteBase = 64'h0000_0002_0000_0000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // PORTS
  logic ar_valid[Ports];
  logic ar_ready[Ports];
  logic [5:0] ar_id[Ports];
  logic [63:0] ar_addr[Ports];
  logic [7:0] ar_len[Ports];
  logic [2:0] ar_size[Ports];
  logic [1:0] ar_burst[Ports];
  logic r_valid[Ports];
  logic r_ready[Ports];
  logic [5:0] r_id[Ports];
  logic [511:0] r_data[Ports];
  logic [1:0] r_resp[Ports];
  logic r_last[Ports];
  logic [0:0] r_user[Ports];

  logic aw_valid;
  logic aw_ready;
  logic [63:0] aw_addr;
  logic [7:0] aw_len;
  logic w_valid;
  logic w_ready;
  logic [511:0] w_data;
  logic [63:0] w_strb;
  logic w_last;
  logic b_valid;
  logic b_ready;
  logic [5:0] b_id;
  logic [1:0] b_resp;

  gxa_axi_mem u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .m0_axi_arvalid(ar_valid[0]),
      .m0_axi_arready(ar_ready[0]),
      .m0_axi_arid   (ar_id[0]),
      .m0_axi_araddr (ar_addr[0]),
      .m0_axi_arlen  (ar_len[0]),
      .m0_axi_arsize (ar_size[0]),
      .m0_axi_arburst(ar_burst[0]),
      .m0_axi_arcache(4'b0011),
      .m0_axi_arprot (3'd0),
      .m0_axi_rvalid (r_valid[0]),
      .m0_axi_rready (r_ready[0]),
      .m0_axi_rid    (r_id[0]),
      .m0_axi_rdata  (r_data[0]),
      .m0_axi_rresp  (r_resp[0]),
      .m0_axi_rlast  (r_last[0]),
      .m0_axi_ruser  (r_user[0]),
      .m1_axi_arvalid(ar_valid[1]),
      .m1_axi_arready(ar_ready[1]),
      .m1_axi_arid   (ar_id[1]),
      .m1_axi_araddr (ar_addr[1]),
      .m1_axi_arlen  (ar_len[1]),
      .m1_axi_arsize (ar_size[1]),
      .m1_axi_arburst(ar_burst[1]),
      .m1_axi_arcache(4'b0011),
      .m1_axi_arprot (3'd0),
      .m1_axi_rvalid (r_valid[1]),
      .m1_axi_rready (r_ready[1]),
      .m1_axi_rid    (r_id[1]),
      .m1_axi_rdata  (r_data[1]),
      .m1_axi_rresp  (r_resp[1]),
      .m1_axi_rlast  (r_last[1]),
      .m1_axi_ruser  (r_user[1]),
      .m_axi_awvalid (aw_valid),
      .m_axi_awready (aw_ready),
      .m_axi_awid    (6'd0),
      .m_axi_awaddr  (aw_addr),
      .m_axi_awlen   (aw_len),
      .m_axi_awsize  (3'd6),
      .m_axi_awburst (2'b01),
      .m_axi_awcache (4'b0011),
      .m_axi_awprot  (3'd0),
      .m_axi_wvalid  (w_valid),
      .m_axi_wready  (w_ready),
      .m_axi_wdata   (w_data),
      .m_axi_wstrb   (w_strb),
      .m_axi_wlast   (w_last),
      .m_axi_bvalid  (b_valid),
      .m_axi_bready  (b_ready),
      .m_axi_bid     (b_id),
      .m_axi_bresp   (b_resp)
  );

  int unsigned errors;
  int unsigned cycles;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %s", what);
  endfunction

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WatchdogCycles) begin
      $display("ERROR: watchdog expired after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic logic [511:0] pattern(longint unsigned addr);
    return {8{addr ^ 64'h5a5a_0000_c3c3_0000}};
  endfunction

  // READ MASTER
  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    int              beat;
  } req_t;

  req_t to_issue[Ports][$];
  req_t outstanding[Ports][$];
  int unsigned rready_stall;
  bit check_resp;  // beats are checked against the directed fault list
  fault_range_t expected_faults[$];

  int unsigned beats_seen[Ports];
  int unsigned bursts_done[Ports];
  int unsigned out_of_order_seen[Ports];
  int unsigned interleave_seen[Ports];
  int unsigned stray_seen[Ports];
  int unsigned slverr_seen;
  int unsigned decerr_seen;
  int unsigned poison_seen;
  int unsigned last_beat_faults;
  logic [2:0] seen_fault[longint unsigned];  // resp and poison by beat address
  int unsigned taken_at[Ports][longint unsigned];  // beats taken by port and address

  function automatic bit in_range(longint unsigned addr, int kind);
    foreach (expected_faults[i])
    if (expected_faults[i].kind == kind && addr >= expected_faults[i].base &&
        addr - expected_faults[i].base < expected_faults[i].size)
      return 1'b1;
    return 1'b0;
  endfunction

  task automatic read(int port, int id, longint unsigned addr, int len);
    req_t r;
    r.id   = id;
    r.addr = addr;
    r.len  = len;
    r.beat = 0;
    to_issue[port].push_back(r);
  endtask

  for (genvar p = 0; p < Ports; p++) begin : g_master
    logic hold_valid;
    logic [5:0] hold_id;
    logic [511:0] hold_data;
    logic hold_last;

    assign ar_size[p]  = 3'd6;
    assign ar_burst[p] = 2'b01;

    always @(posedge clk) begin
      if (!rst_n) begin
        ar_valid[p] <= 1'b0;
        r_ready[p]  <= 1'b0;
        hold_valid  <= 1'b0;
        to_issue[p].delete();
        outstanding[p].delete();
      end else begin
        // address
        if (ar_valid[p] && ar_ready[p]) outstanding[p].push_back(to_issue[p].pop_front());
        if (to_issue[p].size() != 0) begin
          ar_valid[p] <= 1'b1;
          ar_id[p] <= 6'(to_issue[p][0].id);
          ar_addr[p] <= to_issue[p][0].addr;
          ar_len[p] <= 8'(to_issue[p][0].len);
        end else begin
          ar_valid[p] <= 1'b0;
        end

        // R held while not ready
        if (hold_valid && (!r_valid[p] || r_id[p] != hold_id || r_data[p] != hold_data ||
                           r_last[p] != hold_last))
          fail($sformatf("port %0d: R changed before RREADY", p));
        hold_valid <= r_valid[p] && !r_ready[p];
        hold_id <= r_id[p];
        hold_data <= r_data[p];
        hold_last <= r_last[p];

        if (r_valid[p] && r_ready[p]) take_beat(p);
        r_ready[p] <= $urandom_range(99) >= rready_stall;
      end
    end
  end

  function automatic void take_beat(int p);
    int hit = -1;
    longint unsigned addr;
    logic [2:0] fault;
    beats_seen[p]++;
    for (int i = 0; i < outstanding[p].size(); i++) begin
      if (outstanding[p][i].id == int'(r_id[p])) begin
        hit = i;
        break;
      end
    end
    if (hit < 0) begin
      stray_seen[p]++;
      return;
    end
    for (int i = 0; i < outstanding[p].size(); i++) begin
      if (i != hit && outstanding[p][i].beat != 0) begin
        interleave_seen[p]++;
        break;
      end
    end
    for (int i = 0; i < hit; i++) begin
      if (outstanding[p][i].beat == 0 && outstanding[p][hit].beat == 0) begin
        out_of_order_seen[p]++;
        break;
      end
    end
    addr = outstanding[p][hit].addr + 64 * longint'(outstanding[p][hit].beat);
    taken_at[p][addr]++;
    if (outstanding[p][hit].addr[5:0] == 0 && r_data[p] != pattern(addr))
      fail($sformatf("port %0d: data at %h", p, addr));
    if (r_last[p] != (outstanding[p][hit].beat == outstanding[p][hit].len))
      fail($sformatf("port %0d: RLAST %0d at beat %0d", p, r_last[p], outstanding[p][hit].beat));

    fault = {r_resp[p], r_user[p][0]};
    if (seen_fault.exists(addr) && seen_fault[addr] != fault)
      fail($sformatf("port %0d: fault at %h changed between reads", p, addr));
    seen_fault[addr] = fault;
    if (r_resp[p] == 2'b10) slverr_seen++;
    if (r_resp[p] == 2'b11) decerr_seen++;
    if (r_user[p][0]) poison_seen++;
    if (fault != 0 && r_last[p] && outstanding[p][hit].len != 0) last_beat_faults++;
    if (check_resp) begin
      logic [1:0] want_resp;
      want_resp = in_range(addr, FaultSlverr) ? 2'b10 : in_range(addr, FaultDecerr) ? 2'b11 : 2'b00;
      if (r_resp[p] != want_resp) fail($sformatf("port %0d: RRESP %0d at %h", p, r_resp[p], addr));
      if (r_user[p][0] != in_range(addr, FaultPoison))
        fail($sformatf("port %0d: poison %0d at %h", p, r_user[p][0], addr));
    end

    if (outstanding[p][hit].beat == outstanding[p][hit].len) begin
      outstanding[p].delete(hit);
      bursts_done[p]++;
    end else begin
      outstanding[p][hit].beat++;
    end
  endfunction

  function automatic int open_reads();
    return to_issue[0].size() + to_issue[1].size() + outstanding[0].size() + outstanding[1].size();
  endfunction

  task automatic wait_reads(int unsigned limit);
    int unsigned waited = 0;
    while (open_reads() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (open_reads() != 0)
      fail($sformatf("%0d reads still open after %0d cycles", open_reads(), limit));
  endtask

  function automatic void clear_counts();
    for (int p = 0; p < Ports; p++) begin
      beats_seen[p] = 0;
      bursts_done[p] = 0;
      out_of_order_seen[p] = 0;
      interleave_seen[p] = 0;
      stray_seen[p] = 0;
    end
    slverr_seen = 0;
    decerr_seen = 0;
    poison_seen = 0;
    last_beat_faults = 0;
    seen_fault.delete();
    taken_at[0].delete();
    taken_at[1].delete();
  endfunction

  // Random bursts on both ports, IDs drawn from a small pool so that same-ID
  // ordering is exercised.
  task automatic random_reads(int count, int ids);
    for (int n = 0; n < count; n++) begin
      int p = $urandom_range(1);
      int len = $urandom_range(3);
      longint unsigned page = longint'($urandom_range(15));
      longint unsigned slot = longint'($urandom_range(63 - len));
      read(p, $urandom_range(ids - 1), ReadBase + page * 4096 + slot * 64, len);
    end
  endtask

  // WRITE MASTER
  task automatic write(longint unsigned addr, int len, logic [63:0] strb, output logic [1:0] resp);
    fork
      begin
        repeat ($urandom_range(2)) @(posedge clk);
        aw_valid <= 1'b1;
        aw_addr  <= addr;
        aw_len   <= 8'(len);
        do @(posedge clk); while (!aw_ready);
        aw_valid <= 1'b0;
      end
      begin
        for (int beat = 0; beat <= len; beat++) begin
          w_valid <= 1'b1;
          w_data  <= pattern(addr + 64 * longint'(beat)) ^ {512{1'b1}};
          w_strb  <= strb;
          w_last  <= beat == len;
          do @(posedge clk); while (!w_ready);
        end
        w_valid <= 1'b0;
      end
    join
    b_ready <= 1'b1;
    do @(posedge clk); while (!b_valid);
    resp = b_resp;
    b_ready <= 1'b0;
  endtask

  function automatic int written_outside();
    int n = 0;
    foreach (u_mem.wr_log[i]) if (!u_mem.wr_log[i].in_window) n++;
    return n;
  endfunction

  // PHASES
  rd_cfg_t rcfg;
  wr_cfg_t wcfg;
  logic [1:0] resp;
  int unsigned expected_violations;
  int unsigned logged_poison;

  initial begin
    rst_n = 1'b0;
    aw_valid = 1'b0;
    w_valid = 1'b0;
    b_ready = 1'b0;
    rready_stall = 0;
    check_resp = 1'b1;
    expected_violations = 0;
    for (longint unsigned a = ReadBase; a < ReadBase + 16 * 4096; a += 64)
    u_mem.write_beat(a, pattern(a));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // in order, fixed latency, no stalls
    clear_counts();
    random_reads(200, 8);
    wait_reads(20_000);
    if (out_of_order_seen[0] + out_of_order_seen[1] != 0)
      fail("in-order mode answered out of order");
    if (interleave_seen[0] + interleave_seen[1] != 0) fail("in-order mode interleaved");
    $display("in order: %0d bursts", bursts_done[0] + bursts_done[1]);

    // out of order, interleaved, random latency and stalls
    clear_counts();
    rcfg = rd_cfg_default();
    rcfg.latency_min = 5;
    rcfg.latency_max = 60;
    rcfg.out_of_order = 1'b1;
    rcfg.interleave = 1'b1;
    rcfg.arready_stall = 20;
    rcfg.rvalid_stall = 20;
    u_mem.set_read_config(0, rcfg);
    u_mem.set_read_config(1, rcfg);
    rready_stall = 20;
    random_reads(600, 64);
    wait_reads(50_000);
    for (int p = 0; p < Ports; p++) begin
      if (out_of_order_seen[p] == 0) fail($sformatf("port %0d: no out-of-order answer", p));
      if (interleave_seen[p] == 0) fail($sformatf("port %0d: no interleaving", p));
      $display("port %0d: %0d bursts, %0d out of order, %0d interleaved beats", p, bursts_done[p],
               out_of_order_seen[p], interleave_seen[p]);
    end

    // faults by address range, last beats of bursts included
    clear_counts();
    u_mem.add_fault(ReadBase + 64 * 3, 64, FaultSlverr);
    u_mem.add_fault(ReadBase + 64 * 7, 64, FaultDecerr);
    u_mem.add_fault(ReadBase + 64 * 9, 128, FaultPoison);
    u_mem.add_fault(ReadBase + 64 * 7, 64, FaultPoison);
    expected_faults = u_mem.faults;
    read(0, 1, ReadBase, 3);  // SLVERR on the last beat
    read(1, 2, ReadBase + 64 * 4, 3);  // DECERR and poison on the last beat
    read(0, 3, ReadBase + 64 * 8, 3);
    read(1, 4, ReadBase + 64 * 12, 0);
    wait_reads(5_000);
    if (slverr_seen != 1 || decerr_seen != 1 || poison_seen != 3)
      fail($sformatf(
           "range faults seen: SLVERR %0d DECERR %0d poison %0d",
           slverr_seen,
           decerr_seen,
           poison_seen
           ));
    if (last_beat_faults != 2)
      fail($sformatf("%0d faults on last beats, 2 expected", last_beat_faults));
    u_mem.clear_faults();

    // faults by rate, kept per address and logged
    clear_counts();
    check_resp = 1'b0;
    u_mem.clear_logs();
    rcfg.poison_ppm = 100_000;
    rcfg.slverr_ppm = 50_000;
    rcfg.decerr_ppm = 50_000;
    u_mem.set_read_config(0, rcfg);
    u_mem.set_read_config(1, rcfg);
    random_reads(400, 64);
    wait_reads(50_000);
    if (poison_seen == 0 || slverr_seen == 0 || decerr_seen == 0)
      fail("rate faults missing a kind");
    logged_poison = 0;
    foreach (u_mem.fault_log[i]) begin
      automatic longint unsigned a = u_mem.fault_log[i].addr;
      if (!seen_fault.exists(a)) fail($sformatf("logged fault at %h never seen", a));
      else if (seen_fault[a] == 0) fail($sformatf("logged fault at %h served clean", a));
      if (u_mem.fault_log[i].kind == FaultPoison) logged_poison++;
    end
    foreach (seen_fault[a]) begin
      automatic int found = 0;
      foreach (u_mem.fault_log[i]) if (u_mem.fault_log[i].addr == a) found = 1;
      if (seen_fault[a] != 0 && found == 0) fail($sformatf("fault at %h not logged", a));
    end
    $display("rate faults: SLVERR %0d DECERR %0d poison %0d beats, %0d addresses logged",
             slverr_seen, decerr_seen, poison_seen, u_mem.fault_log.size());
    rcfg.poison_ppm = 0;
    rcfg.slverr_ppm = 0;
    rcfg.decerr_ppm = 0;

    // stray IDs
    clear_counts();
    u_mem.clear_logs();
    rcfg.stray_ppm = 50_000;
    u_mem.set_read_config(0, rcfg);
    u_mem.set_read_config(1, rcfg);
    random_reads(200, 16);
    wait_reads(50_000);
    repeat (20) @(posedge clk);
    rcfg.stray_ppm = 0;
    u_mem.set_read_config(0, rcfg);
    u_mem.set_read_config(1, rcfg);
    repeat (4) @(posedge clk);
    if (stray_seen[0] + stray_seen[1] == 0) fail("no stray beat");
    if (stray_seen[0] != u_mem.stray_sent[0] || stray_seen[1] != u_mem.stray_sent[1])
      fail("stray beats seen and sent differ");
    if (u_mem.reads_open() != 0) fail($sformatf("%0d reads open in the log", u_mem.reads_open()));
    foreach (u_mem.rd_log[i])
    if (u_mem.rd_log[i].beats_taken != u_mem.rd_log[i].beats)
      fail($sformatf(
           "burst %0d taken %0d times for %0d beats",
           i,
           u_mem.rd_log[i].beats_taken,
           u_mem.rd_log[i].beats
           ));
    $display("stray: %0d beats on port 0, %0d on port 1", stray_seen[0], stray_seen[1]);

    // read counts by address, strays left out
    begin
      longint unsigned taken = 0;
      for (int p = 0; p < Ports; p++) begin
        for (longint unsigned a = ReadBase; a < ReadBase + 16 * 4096; a += 64) begin
          int unsigned want;  // static in this block, so set on every pass
          want = taken_at[p].exists(a) ? taken_at[p][a] : 0;
          taken += want;
          if (u_mem.reads_of_beat(a, p) != want)
            fail($sformatf("port %0d: %0d reads counted at %h, %0d taken", p,
                           u_mem.reads_of_beat(a, p), a, want));
        end
      end
      if (u_mem.beats_read(ReadBase, 16 * 4096) != taken)
        fail($sformatf("%0d beats counted in the read area, %0d taken",
                       u_mem.beats_read(ReadBase, 16 * 4096), taken));
      if (taken != beats_seen[0] + beats_seen[1] - stray_seen[0] - stray_seen[1])
        fail("beats taken in the read area differ from the beats answered");
      $display("read counts: %0d beats", taken);
    end

    // unanswered, then answered late
    clear_counts();
    u_mem.clear_logs();
    u_mem.add_fault(ReadBase + 4096 * 5, 64, FaultUnanswered);
    read(0, 5, ReadBase + 4096 * 5, 0);
    read(0, 6, ReadBase + 4096 * 6, 1);
    repeat (2000) @(posedge clk);
    if (outstanding[0].size() != 1 || outstanding[0][0].id != 5)
      fail("unanswered burst answered, or another burst left open");
    if (u_mem.reads_open() != 0) fail("unanswered burst counted as open");
    rcfg.late_cycles = 300;
    u_mem.set_read_config(0, rcfg);
    read(0, 7, ReadBase + 4096 * 5, 0);
    repeat (250) @(posedge clk);
    if (bursts_done[0] != 1) fail("late burst answered before its delay");
    repeat (200) @(posedge clk);
    if (bursts_done[0] != 2) fail("late burst not answered after its delay");
    u_mem.clear_faults();
    rcfg.late_cycles = 0;
    u_mem.set_read_config(0, rcfg);

    // reset with traffic in flight
    random_reads(100, 64);
    repeat (30) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    for (int p = 0; p < Ports; p++)
    if (ar_ready[p] || r_valid[p]) fail($sformatf("port %0d: ready or valid during reset", p));
    if (aw_ready || w_ready || b_valid) fail("write port: ready or valid during reset");
    rst_n <= 1'b1;
    @(posedge clk);
    clear_counts();
    random_reads(100, 64);
    wait_reads(20_000);
    if (bursts_done[0] + bursts_done[1] != 100)
      fail($sformatf("%0d of 100 reads after reset answered", bursts_done[0] + bursts_done[1]));
    if (stray_seen[0] + stray_seen[1] != 0) fail("stale beats after reset");

    // rule checks: each of these bursts breaks one rule
    u_mem.clear_logs();
    read(0, 1, ReadBase + 4096 - 128, 3);  // crosses 4 KiB
    read(1, 2, ReadBase, 4);  // five beats
    read(0, 3, ReadBase + 32, 0);  // not beat aligned
    wait_reads(5_000);
    expected_violations = 3;
    if (u_mem.violations != expected_violations)
      fail($sformatf("%0d read rule violations, %0d expected", u_mem.violations, expected_violations
           ));

    // writes: windows, stalls, error responses
    u_mem.clear_logs();
    wcfg = wr_cfg_default();
    wcfg.latency_min = 1;
    wcfg.latency_max = 20;
    wcfg.awready_stall = 30;
    wcfg.wready_stall = 30;
    wcfg.bvalid_stall = 30;
    u_mem.set_write_config(wcfg);
    u_mem.add_window(WriteBase, 4096);
    u_mem.add_window(WriteBase + 8192, 64 * 4);
    u_mem.add_fault(WriteBase + 64 * 40, 64, FaultWriteSlverr);
    u_mem.add_fault(WriteBase + 8192, 64, FaultWriteDecerr);
    for (int n = 0; n < 20; n++) begin
      write(WriteBase + 64 * longint'(n * 2), 1, '1, resp);
      if (resp != 2'b00) fail($sformatf("write %0d: BRESP %0d", n, resp));
    end
    write(WriteBase + 64 * 40, 3, '1, resp);
    if (resp != 2'b10) fail($sformatf("SLVERR range: BRESP %0d", resp));
    write(WriteBase + 8192, 3, '1, resp);
    if (resp != 2'b11) fail($sformatf("DECERR range: BRESP %0d", resp));
    for (int n = 0; n < 40; n++) begin
      automatic longint unsigned a = WriteBase + 64 * longint'(n);
      if (u_mem.read_beat(a) != (pattern(a) ^ {512{1'b1}})) fail($sformatf("write data at %h", a));
    end
    if (u_mem.violations != 0) fail("writes inside the windows flagged");
    if (u_mem.wr_log.size() != 48)
      fail($sformatf("%0d write beats logged, 48 expected", u_mem.wr_log.size()));
    write(WriteBase + 8192 + 64 * 3, 1, '1, resp);  // second beat leaves the window
    write(WriteBase + 64 * 60, 0, 64'h00ff, resp);  // partial strobes
    repeat (4) @(posedge clk);
    if (written_outside() != 1)
      fail($sformatf("%0d beats outside the windows, 1 expected", written_outside()));
    if (u_mem.violations != 2)
      fail($sformatf("%0d write violations, 2 expected", u_mem.violations));
    if (u_mem.writes_open() != 0)
      fail($sformatf(
           "write queues hold %0d AW, %0d W, %0d B",
           u_mem.aw_queue.size(),
           u_mem.w_queue.size(),
           u_mem.b_queue.size()
           ));

    u_mem.report();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
