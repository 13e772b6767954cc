// Gate-level top-level test of the reduced engine: reset from X, then jobs checked against the reference model.
module tb_gate_top;
  timeunit 1ns; timeprecision 1ps;

  import gxa_pkg::*;
  import gxa_ref_pkg::*;
  import gxa_axi_mem_pkg::*;

  localparam longint unsigned JobRingBase = 64'h0000_0001_0000_0000;
  localparam longint unsigned CplRingBase = 64'h0000_0001_0010_0000;
  localparam longint unsigned DataBase = 64'h0000_0002_0000_0000;
  localparam longint unsigned RegionSpan = 64'h0000_0000_0100_0000;
  localparam int unsigned RingLog2 = 2;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned WatchdogCycles = 100_000;
  localparam logic [31:0] OutFill = 32'h7fa0_7fa0;  // NaN in both output formats

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [11:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  logic m0_axi_arvalid;
  logic m0_axi_arready;
  logic [5:0] m0_axi_arid;
  logic [63:0] m0_axi_araddr;
  logic [7:0] m0_axi_arlen;
  logic [2:0] m0_axi_arsize;
  logic [1:0] m0_axi_arburst;
  logic [3:0] m0_axi_arcache;
  logic [2:0] m0_axi_arprot;
  logic m0_axi_rvalid;
  logic m0_axi_rready;
  logic [5:0] m0_axi_rid;
  logic [511:0] m0_axi_rdata;
  logic [1:0] m0_axi_rresp;
  logic m0_axi_rlast;
  logic [0:0] m0_axi_ruser;

  logic m1_axi_arvalid;
  logic m1_axi_arready;
  logic [5:0] m1_axi_arid;
  logic [63:0] m1_axi_araddr;
  logic [7:0] m1_axi_arlen;
  logic [2:0] m1_axi_arsize;
  logic [1:0] m1_axi_arburst;
  logic [3:0] m1_axi_arcache;
  logic [2:0] m1_axi_arprot;
  logic m1_axi_rvalid;
  logic m1_axi_rready;
  logic [5:0] m1_axi_rid;
  logic [511:0] m1_axi_rdata;
  logic [1:0] m1_axi_rresp;
  logic m1_axi_rlast;
  logic [0:0] m1_axi_ruser;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [5:0] m_axi_awid;
  logic [63:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [511:0] m_axi_wdata;
  logic [63:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [5:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  logic irq;

  gxa_top u_dut (.*);

  gxa_axi_mem u_mem (.*);

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;

  function automatic void expect_eq(string what, longint unsigned seen, longint unsigned expected);
    if (seen !== expected) begin
      errors++;
      $display("ERROR cycle %0d: %s: expected %0h, seen %0h", cycle, what, expected, seen);
    end
  endfunction

  logic [12:0] control;
  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m0_axi_arvalid,
    m0_axi_rready,
    m1_axi_arvalid,
    m1_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    irq
  };

  // Every control output must be known from the end of reset on.
  logic checking = 1'b0;

  always @(negedge clk) begin
    if (checking && $isunknown(control)) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: unknown control output %b", cycle, control);
    end
  end

  longint unsigned last_progress = 0;

  always @(posedge clk) begin
    if (cycle - last_progress > WatchdogCycles) begin
      $display("ERROR cycle %0d: watchdog, no progress for %0d cycles", cycle, WatchdogCycles);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-LITE
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hf;
    s_axil_wvalid  <= 1'b1;
    s_axil_bready  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (s_axil_awready !== 1'b1);
        s_axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (s_axil_wready !== 1'b1);
        s_axil_wvalid <= 1'b0;
      end
    join
    while (s_axil_bvalid !== 1'b1) @(posedge clk);
    expect_eq($sformatf("BRESP of write to %03h", addr), s_axil_bresp, RespOkay);
    @(posedge clk);
    s_axil_bready <= 1'b0;
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (s_axil_arready !== 1'b1);
    s_axil_arvalid <= 1'b0;
    while (s_axil_rvalid !== 1'b1) @(posedge clk);
    data = s_axil_rdata;
    expect_eq($sformatf("RRESP of read of %03h", addr), s_axil_rresp, RespOkay);
    @(posedge clk);
    s_axil_rready <= 1'b0;
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    reg_read(addr, data);
    expect_eq($sformatf("register %03h", addr), data, expected);
  endtask

  // ---------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------
  function automatic void put32(longint unsigned addr, logic [31:0] data);
    u_mem.write_word(addr, data);
    gxa_ref_mem_write32(addr, data);
  endfunction

  function automatic logic [15:0] random_bf16(real span);
    real value;
    value = span * (real'($urandom_range(2000)) - 1000.0) / 1000.0;
    return 16'(gxa_ref_double_to_bf16(value));
  endfunction

  function automatic void fill_bf16(longint unsigned addr, int unsigned elements, real span);
    for (int unsigned i = 0; i < elements; i += 2) begin
      put32(addr + 2 * i, {random_bf16(span), random_bf16(span)});
    end
  endfunction

  // ---------------------------------------------------------------------------
  // JOBS
  // ---------------------------------------------------------------------------
  int unsigned jobs_posted = 0;
  int unsigned records_seen = 0;

  function automatic desc_t make_desc(int unsigned index, int unsigned queries, int unsigned heads,
                                      int unsigned dim, int unsigned neighbors,
                                      int unsigned tokens, out_fmt_e out_fmt);
    desc_t d;
    longint unsigned region;
    int unsigned footprint;

    region = DataBase + RegionSpan * index;
    footprint = int'(row_footprint(KvBf16, 8'(dim)));

    d = '0;
    d.query_base = region;
    d.nbr_base = region + 64'h0010_0000;
    d.table_base = region + 64'h0020_0000;
    d.out_base = region + 64'h00c0_0000;
    d.query_count = 8'(queries);
    d.head_count = 8'(heads);
    d.head_dim = 8'(dim);
    d.nbr_count = 8'(neighbors);
    d.chunk_len = 9'(tokens);
    d.kv_fmt = KvBf16;
    d.out_fmt = out_fmt;
    d.mode = ModeAttention;
    d.row_stride = footprint;
    d.value_offset = tokens * footprint;
    d.head_stride = 2 * tokens * footprint;
    d.chunk_stride = heads * 2 * tokens * footprint;
    d.score_scale = 32'h3e80_0000;  // 0.25
    d.table_bound = neighbors + 1;
    d.tag = 32'h6700_0000 | index;
    d.out_size = 64'(heads * queries * dim * ((out_fmt == OutFp32) ? 4 : 2));
    return with_pass_shape(d);
  endfunction

  function automatic void load_job(int unsigned ring_index, desc_t d);
    logic [31:0] words[32];

    desc_words(d, words);
    foreach (words[i]) put32(JobRingBase + 128 * ring_index + 4 * i, words[i]);
    fill_bf16(d.query_base, 32'(d.head_count) * d.query_count * d.head_dim, 2.0);

    for (int unsigned n = 0; n < d.nbr_count; n++) begin
      put32(d.nbr_base + 8 * n, n + 1);
      put32(d.nbr_base + 8 * n + 4, 32'h0);
    end

    for (int unsigned c = 0; c < d.table_bound; c++) begin
      for (int unsigned h = 0; h < d.head_count; h++) begin
        for (int unsigned r = 0; r < 32'(d.chunk_len); r++) begin
          longint unsigned row_addr;
          row_addr = d.table_base + c * d.chunk_stride + h * d.head_stride + r * d.row_stride;
          fill_bf16(row_addr, d.head_dim, 2.0);
          fill_bf16(row_addr + d.value_offset, d.head_dim, 4.0);
        end
      end
    end

    for (int unsigned i = 0; i < d.out_size; i += 4) put32(d.out_base + i, OutFill);
  endfunction

  task automatic run_job(string name, desc_t d);
    int unsigned ring_index;
    longint unsigned record_addr;
    logic [31:0] word0;
    logic expected_phase;
    int unsigned failures;
    longint unsigned start_cycle;

    ring_index = jobs_posted % (1 << RingLog2);
    expected_phase = ((records_seen >> RingLog2) % 2) == 0;
    record_addr = CplRingBase + 64 * (records_seen % (1 << RingLog2));

    gxa_ref_reset();
    gxa_ref_set_reduced(1);
    load_job(ring_index, d);
    u_mem.add_window(d.out_base, d.out_size);
    void'(gxa_ref_run(JobRingBase + 128 * ring_index, 0));

    start_cycle = cycle;
    jobs_posted++;
    reg_write(RegJobTail, jobs_posted % (1 << RingLog2));

    do begin
      @(posedge clk);
      word0 = u_mem.read_word(record_addr);
    end while (word0[16] !== expected_phase);
    last_progress = cycle;
    records_seen++;

    expect_eq({name, ": status"}, word0[7:0], gxa_ref_status());
    expect_eq({name, ": detail"}, word0[15:8], gxa_ref_detail());
    expect_eq({name, ": sequence"}, u_mem.read_word(record_addr + 4), jobs_posted - 1);
    expect_eq({name, ": tag"}, u_mem.read_word(record_addr + 8), gxa_ref_tag());

    for (int unsigned i = 0; i < gxa_ref_out_bytes() / 4; i++) begin
      gxa_ref_dut_write32(i, u_mem.read_word(d.out_base + 4 * i));
    end
    failures = gxa_ref_check(1);
    if (failures != 0) begin
      errors++;
      $display("ERROR %s: %0d output elements fail the reference check", name, failures);
    end

    repeat (4) @(posedge clk);
    reg_expect(RegCntJobs, records_seen);
    reg_expect(RegCntErrors, 0);
    reg_expect(RegIrqStatus, 32'h1);
    expect_eq({name, ": irq"}, irq, 1);
    reg_write(RegIrqStatus, 32'h1);
    reg_write(RegCplHead, records_seen % (1 << RingLog2));

    $display("%s: status %0d, %0d cycles, %0d elements", name, word0[7:0], cycle - start_cycle,
             gxa_ref_stat_elements());
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    rd_cfg_t rd_cfg;
    wr_cfg_t wr_cfg;

    rd_cfg = rd_cfg_default();
    rd_cfg.latency_min = 10;
    rd_cfg.latency_max = 30;
    rd_cfg.out_of_order = 1'b1;
    rd_cfg.interleave = 1'b1;
    u_mem.set_read_config(0, rd_cfg);
    u_mem.set_read_config(1, rd_cfg);
    wr_cfg = wr_cfg_default();
    wr_cfg.latency_min = 4;
    wr_cfg.latency_max = 12;
    u_mem.set_write_config(wr_cfg);
    u_mem.add_window(CplRingBase, 64 << RingLog2);

    // Every register and RAM of the netlist starts at X.
    repeat (ResetCycles) @(posedge clk);
    checking = 1'b1;
    #0.5;
    expect_eq("valid and ready outputs at the end of reset", control, '0);
    rst_n <= 1'b1;
    @(posedge clk);

    reg_expect(RegId, IdValue);
    reg_write(RegJobBaseLo, JobRingBase[31:0]);
    reg_write(RegJobBaseHi, JobRingBase[63:32]);
    reg_write(RegJobSize, RingLog2);
    reg_write(RegCplBaseLo, CplRingBase[31:0]);
    reg_write(RegCplBaseHi, CplRingBase[63:32]);
    reg_write(RegCplSize, RingLog2);
    reg_write(RegIrqEnable, 32'h3);
    reg_write(RegCtrl, 32'h1);
    reg_write(RegJobTail, 0);
    reg_write(RegCplHead, 0);

    run_job("bf16 2q 2h d32 2x8", make_desc(0, 2, 2, 32, 2, 8, OutBf16));
    run_job("fp32 out 3q 1h d32 3x5", make_desc(1, 3, 1, 32, 3, 5, OutFp32));

    reg_expect(RegStatus, 32'h0);
    expect_eq("memory model rule violations", u_mem.violations, 0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
