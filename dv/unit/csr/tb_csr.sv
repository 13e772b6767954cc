// Register map, access types and AXI4-Lite handshakes of gxa_csr.
module tb_csr;
  import gxa_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  logic        ctrl_enable;
  logic        enable_set;
  logic [63:0] job_base;
  logic [ 4:0] job_size;
  logic [15:0] job_tail;
  logic [63:0] cpl_base;
  logic [ 4:0] cpl_size;
  logic [15:0] cpl_head;
  logic [31:0] timeout_cycles;
  logic        abort_valid;
  logic [31:0] abort_seq;
  logic [ 1:0] irq_enable;
  logic [ 1:0] irq_clear;
  logic [ 1:0] stray_beat;

  // status inputs hold fixed, distinct values
  localparam logic [15:0] JobHeadIn = 16'h1234;
  localparam logic [15:0] CplTailIn = 16'h0abc;
  localparam logic [31:0] CurSeqIn = 32'hc0de_0001;
  localparam logic [31:0] NextSeqIn = 32'hc0de_0002;
  localparam logic [31:0] CntJobsIn = 32'h0000_0101;
  localparam logic [31:0] CntErrorsIn = 32'h0000_0202;
  localparam logic [31:0] CntDroppedIn = 32'h0000_0303;
  localparam logic [1:0] IrqStatusIn = 2'b10;

  gxa_csr u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (3'b000),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_bresp      (bresp),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (3'b000),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .ctrl_enable       (ctrl_enable),
      .enable_set        (enable_set),
      .job_base          (job_base),
      .job_size          (job_size),
      .job_tail          (job_tail),
      .cpl_base          (cpl_base),
      .cpl_size          (cpl_size),
      .cpl_head          (cpl_head),
      .timeout_cycles    (timeout_cycles),
      .abort_valid       (abort_valid),
      .abort_seq         (abort_seq),
      .irq_enable        (irq_enable),
      .irq_clear         (irq_clear),
      .busy              (1'b1),
      .abort_hit         (1'b0),
      .cpl_full          (1'b1),
      .job_head          (JobHeadIn),
      .cpl_tail          (CplTailIn),
      .cur_seq           (CurSeqIn),
      .next_seq          (NextSeqIn),
      .irq_status        (IrqStatusIn),
      .cnt_jobs          (CntJobsIn),
      .cnt_errors        (CntErrorsIn),
      .cnt_dropped_writes(CntDroppedIn),
      .stray_beat        (stray_beat)
  );

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned abort_pulses = 0;
  logic [31:0] last_abort;
  int unsigned enable_pulses = 0;
  logic [1:0] clear_seen = '0;
  int unsigned cycles = 0;

  task automatic expect_eq(string what, logic [31:0] seen, logic [31:0] want);
    checks++;
    if (seen !== want) begin
      errors++;
      $error("%s: seen %h, expected %h", what, seen, want);
    end
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("TEST FAILED watchdog after %0d cycles", cycles);
      $finish;
    end
    if (rst_n && abort_valid) begin
      abort_pulses <= abort_pulses + 1;
      last_abort   <= abort_seq;
    end
    if (rst_n && enable_set) enable_pulses <= enable_pulses + 1;
    if (rst_n) clear_seen <= clear_seen | irq_clear;
  end

  // every handshake output stays low through reset
  always @(posedge clk) begin
    if (!rst_n && (awready || wready || arready || bvalid || rvalid)) begin
      errors++;
      $error("handshake output high during reset");
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-LITE MASTER
  // ---------------------------------------------------------------------------
  typedef enum int {
    Together,
    AwFirst,
    WFirst
  } order_e;

  task automatic stall(int unsigned most);
    repeat ($urandom_range(0, most)) @(negedge clk);
  endtask

  task automatic send_aw(logic [11:0] addr);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = 'x;
  endtask

  task automatic send_w(logic [31:0] data, logic [3:0] strb);
    @(negedge clk);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strb;
    do @(posedge clk); while (!wready);
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = 'x;
  endtask

  task automatic take_b(output logic [1:0] resp);
    forever begin
      @(negedge clk);
      bready = ($urandom_range(0, 3) == 0);
      @(posedge clk);
      if (bvalid && bready) begin
        resp = bresp;
        break;
      end
    end
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic write_order(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, order_e order,
                             output logic [1:0] resp);
    fork
      begin
        if (order == WFirst) repeat ($urandom_range(1, 4)) @(negedge clk);
        send_aw(addr);
      end
      begin
        if (order == AwFirst) repeat ($urandom_range(1, 4)) @(negedge clk);
        send_w(data, strb);
      end
    join
    take_b(resp);
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [1:0] want_resp,
                           logic [3:0] strb = 4'hf);
    logic [1:0] resp;
    order_e order;
    order = order_e'($urandom_range(0, 2));
    write_order(addr, data, strb, order, resp);
    expect_eq($sformatf("BRESP of write to %h", addr), 32'(resp), 32'(want_resp));
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 'x;
    forever begin
      rready = ($urandom_range(0, 3) == 0);
      @(posedge clk);
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic check_read(logic [11:0] addr, logic [31:0] want, logic [1:0] want_resp = RespOkay);
    logic [31:0] data;
    logic [ 1:0] resp;
    read_reg(addr, data, resp);
    expect_eq($sformatf("RRESP of %h", addr), 32'(resp), 32'(want_resp));
    expect_eq($sformatf("RDATA of %h", addr), data, want);
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER TABLE
  // ---------------------------------------------------------------------------
  typedef enum int {
    AccRo,
    AccRw,
    AccWo,
    AccW1c
  } access_e;

  typedef struct {
    logic [11:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     rw_mask;     // bits that read back what was written
    bit              config_reg;  // refused while enabled
  } reg_t;

  reg_t regs[$];

  function automatic void add(logic [11:0] addr, access_e access, logic [31:0] reset,
                              logic [31:0] rw_mask, bit config_reg);
    reg_t r;
    r.addr = addr;
    r.access = access;
    r.reset = reset;
    r.rw_mask = rw_mask;
    r.config_reg = config_reg;
    regs.push_back(r);
  endfunction

  initial begin
    add(RegId, AccRo, 32'h4758_4131, '0, 0);
    add(RegVersion, AccRo, 32'h0001_0001, '0, 0);
    add(RegCtrl, AccRw, 32'h0, 32'h1, 0);
    add(RegStatus, AccRo, 32'h5, '0, 0);  // busy and cpl_full inputs are 1
    add(RegJobBaseLo, AccRw, 32'h0, 32'hffff_ff80, 1);
    add(RegJobBaseHi, AccRw, 32'h0, 32'hffff_ffff, 1);
    add(RegJobSize, AccRw, 32'h1, 32'h0, 1);  // clamped, checked on its own
    add(RegJobHead, AccRo, 32'(JobHeadIn), '0, 0);
    add(RegJobTail, AccRw, 32'h0, 32'h0, 0);  // modulo the size, checked on its own
    add(RegCplBaseLo, AccRw, 32'h0, 32'hffff_ffc0, 1);
    add(RegCplBaseHi, AccRw, 32'h0, 32'hffff_ffff, 1);
    add(RegCplSize, AccRw, 32'h1, 32'h0, 1);
    add(RegCplHead, AccRw, 32'h0, 32'h0, 0);
    add(RegCplTail, AccRo, 32'(CplTailIn), '0, 0);
    add(RegTimeout, AccRw, 32'h0010_0000, 32'hffff_ffff, 0);
    add(RegAbort, AccWo, 32'h0, '0, 0);
    add(RegCurSeq, AccRo, CurSeqIn, '0, 0);
    add(RegNextSeq, AccRo, NextSeqIn, '0, 0);
    add(RegIrqStatus, AccW1c, 32'(IrqStatusIn), '0, 0);
    add(RegIrqEnable, AccRw, 32'h0, 32'h3, 0);
    add(RegCntJobs, AccRo, CntJobsIn, '0, 0);
    add(RegCntErrors, AccRo, CntErrorsIn, '0, 0);
    add(RegCntStrayBeats, AccRo, 32'h0, '0, 0);
    add(RegCntDroppedWrites, AccRo, CntDroppedIn, '0, 0);
  end

  // ---------------------------------------------------------------------------
  // SEQUENCES
  // ---------------------------------------------------------------------------
  task automatic check_reset_values();
    foreach (regs[i]) check_read(regs[i].addr, regs[i].reset);
  endtask

  task automatic check_access_types();
    int unsigned pulses;
    foreach (regs[i]) begin
      unique case (regs[i].access)
        AccRo: begin
          write_reg(regs[i].addr, ~regs[i].reset, RespSlverr);
          check_read(regs[i].addr, regs[i].reset);
        end
        AccRw: begin
          if (regs[i].rw_mask != '0 && regs[i].addr != RegCtrl) begin
            logic [31:0] value;
            value = $urandom;
            write_reg(regs[i].addr, value, RespOkay);
            check_read(regs[i].addr, value & regs[i].rw_mask);
            write_reg(regs[i].addr, regs[i].reset, RespOkay);
            check_read(regs[i].addr, regs[i].reset);
          end
        end
        AccWo: begin
          pulses = abort_pulses;
          write_reg(regs[i].addr, 32'h0000_0042, RespOkay);
          repeat (2) @(posedge clk);
          expect_eq("abort pulses", abort_pulses, pulses + 1);
          expect_eq("abort value", last_abort, 32'h42);
          check_read(regs[i].addr, '0);
        end
        AccW1c: begin
          clear_seen = '0;
          write_reg(regs[i].addr, 32'h0000_0002, RespOkay);
          repeat (2) @(posedge clk);
          expect_eq("irq clear", 32'(clear_seen), 32'h2);
          clear_seen = '0;
          write_reg(regs[i].addr, 32'h0000_0003, RespOkay, 4'b1110);
          repeat (2) @(posedge clk);
          expect_eq("irq clear without strobe", 32'(clear_seen), 32'h0);
        end
        default: ;
      endcase
    end
  endtask

  task automatic check_unmapped();
    logic [11:0] holes[] = '{
        12'h024,
        12'h028,
        12'h02c,
        12'h044,
        12'h048,
        12'h04c,
        12'h068,
        12'h06c,
        12'h080,
        12'h400,
        12'hffc
    };
    foreach (holes[i]) begin
      write_reg(holes[i], 32'hffff_ffff, RespSlverr);
      check_read(holes[i], '0, RespSlverr);
    end
  endtask

  task automatic check_sizes_and_doorbells();
    write_reg(RegJobSize, 32'd0, RespOkay);
    check_read(RegJobSize, 32'd1);
    write_reg(RegJobSize, 32'd17, RespOkay);
    check_read(RegJobSize, 32'd16);
    write_reg(RegJobSize, 32'hffff_ffff, RespOkay);
    check_read(RegJobSize, 32'd16);
    write_reg(RegJobSize, 32'd3, RespOkay);
    check_read(RegJobSize, 32'd3);
    write_reg(RegJobTail, 32'd13, RespOkay);
    check_read(RegJobTail, 32'd5);
    expect_eq("job_tail port", 32'(job_tail), 32'd5);
    write_reg(RegCplSize, 32'd4, RespOkay);
    write_reg(RegCplHead, 32'h0001_0017, RespOkay);
    check_read(RegCplHead, 32'h7);
    expect_eq("cpl_size port", 32'(cpl_size), 32'd4);
    write_reg(RegJobBaseLo, 32'h1234_56ff, RespOkay);
    expect_eq("job_base port", job_base[31:0], 32'h1234_5680);
    write_reg(RegCplBaseLo, 32'h1234_56ff, RespOkay);
    expect_eq("cpl_base port", cpl_base[31:0], 32'h1234_56c0);
  endtask

  task automatic check_strobes();
    write_reg(RegTimeout, 32'h1111_1111, RespOkay);
    write_reg(RegTimeout, 32'haabb_ccdd, RespOkay, 4'b0101);
    check_read(RegTimeout, 32'h11bb_11dd);
    write_reg(RegTimeout, 32'h9988_7766, RespOkay, 4'b1010);
    check_read(RegTimeout, 32'h99bb_77dd);
    write_reg(RegTimeout, 32'h0, RespOkay, 4'b0000);
    check_read(RegTimeout, 32'h99bb_77dd);
    expect_eq("timeout port", timeout_cycles, 32'h99bb_77dd);
  endtask

  task automatic check_enable_lock();
    int unsigned pulses;
    pulses = enable_pulses;
    write_reg(RegJobBaseHi, 32'h0000_00aa, RespOkay);
    write_reg(RegCtrl, 32'h1, RespOkay);
    repeat (2) @(posedge clk);
    expect_eq("enable_set pulses", enable_pulses, pulses + 1);
    write_reg(RegCtrl, 32'hffff_ffff, RespOkay);
    check_read(RegCtrl, 32'h1);
    repeat (2) @(posedge clk);
    expect_eq("no enable_set while enabled", enable_pulses, pulses + 1);
    foreach (regs[i]) begin
      if (regs[i].config_reg) write_reg(regs[i].addr, 32'h5555_5555, RespSlverr);
    end
    check_read(RegJobBaseHi, 32'h0000_00aa);
    check_read(RegJobSize, 32'd3);
    check_read(RegCplSize, 32'd4);
    write_reg(RegJobTail, 32'd2, RespOkay);
    check_read(RegJobTail, 32'd2);
    write_reg(RegCtrl, 32'h0, RespOkay, 4'b0001);
    check_read(RegCtrl, 32'h0);
    write_reg(RegJobBaseHi, 32'h0, RespOkay);
    check_read(RegJobBaseHi, 32'h0);
  endtask

  task automatic check_orders();
    logic [1:0] resp;
    for (int order = 0; order < 3; order++) begin
      for (int n = 0; n < 8; n++) begin
        logic [31:0] value;
        value = $urandom;
        write_order(RegTimeout, value, 4'hf, order_e'(order), resp);
        expect_eq("BRESP of ordered write", 32'(resp), 32'(RespOkay));
        check_read(RegTimeout, value);
      end
    end
  endtask

  // A read and a write in flight together, each with random stalls.
  task automatic check_overlap();
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int n = 0; n < 20; n++) begin
      fork
        write_reg(RegIrqEnable, 32'(n & 3), RespOkay);
        read_reg(RegId, data, resp);
      join
      expect_eq("ID during a write", data, IdValue);
      check_read(RegIrqEnable, 32'(n & 3));
    end
  endtask

  task automatic check_stray_counter();
    @(negedge clk);
    stray_beat = 2'b11;
    @(negedge clk);
    stray_beat = 2'b01;
    @(negedge clk);
    stray_beat = 2'b00;
    check_read(RegCntStrayBeats, 32'd3);
  endtask

  // Reset while a write has its address taken and its data outstanding, and
  // while a read response is held back.
  task automatic check_reset_in_flight();
    @(negedge clk);
    write_reg(RegTimeout, 32'h0000_0777, RespOkay);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = RegTimeout;
    arvalid = 1'b1;
    araddr  = RegId;
    rready  = 1'b0;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    arvalid = 1'b0;
    repeat (2) @(negedge clk);
    rst_n  = 1'b0;
    wvalid = 1'b1;
    wdata  = 32'h0000_0999;
    wstrb  = 4'hf;
    repeat (3) @(negedge clk);
    wvalid  = 1'b0;
    rst_n   = 1'b1;
    // an access in the very first cycle after reset
    awvalid = 1'b1;
    awaddr  = RegIrqEnable;
    wvalid  = 1'b1;
    wdata   = 32'h3;
    arvalid = 1'b1;
    araddr  = RegTimeout;
    fork
      begin
        do @(posedge clk); while (!awready);
        @(negedge clk) awvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        @(negedge clk) wvalid = 1'b0;
      end
      begin
        do @(posedge clk); while (!arready);
        @(negedge clk) arvalid = 1'b0;
        rready = 1'b1;
        do @(posedge clk); while (!rvalid);
        expect_eq("TIMEOUT right after reset", rdata, TimeoutReset);
        @(negedge clk) rready = 1'b0;
      end
    join
    begin
      logic [1:0] resp;
      take_b(resp);
      expect_eq("BRESP right after reset", 32'(resp), 32'(RespOkay));
    end
    check_read(RegIrqEnable, 32'h3);
    check_read(RegTimeout, TimeoutReset);
    check_read(RegCtrl, 32'h0);
    check_read(RegJobSize, 32'h1);
    write_reg(RegIrqEnable, 32'h0, RespOkay);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    stray_beat = '0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    check_reset_values();
    check_access_types();
    check_unmapped();
    check_sizes_and_doorbells();
    check_strobes();
    check_enable_lock();
    check_orders();
    check_overlap();
    check_stray_counter();
    check_reset_in_flight();
    check_reset_values();

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
