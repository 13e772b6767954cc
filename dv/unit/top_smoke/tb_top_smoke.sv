// Directed bring-up of gxa_top from doorbell to completion record.
module tb_top_smoke;
  import gxa_pkg::*;
  import gxa_ref_pkg::*;
  import gxa_axi_mem_pkg::*;

  localparam longint unsigned JobRingBase = 64'h0000_0001_0000_0000;
  localparam longint unsigned CplRingBase = 64'h0000_0001_0010_0000;
  localparam longint unsigned DataBase = 64'h0000_0002_0000_0000;
  localparam longint unsigned RegionSpan = 64'h0000_0000_0100_0000;
  localparam int unsigned RingLog2 = 2;  // both rings wrap within the run
  localparam int unsigned WatchdogCycles = 400_000;
  localparam logic [31:0] OutFill = 32'h7fa0_7fa0;  // NaN in both output formats

  // ---------------------------------------------------------------------------
  // CLOCK, RESET AND DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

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
  logic s_axil_bready = 1'b1;  // held high, see reg_write
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b1;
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
    if (seen != expected) begin
      errors++;
      $display("ERROR cycle %0d: %s: expected %0h, seen %0h", cycle, what, expected, seen);
    end
  endfunction

  // Every valid and ready output must be low from the first edge that saw
  // rst_n low.
  logic rst_seen_low = 1'b0;
  always @(posedge clk) rst_seen_low <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n && rst_seen_low) begin
      if (s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid ||
          m0_axi_arvalid || m0_axi_rready || m1_axi_arvalid || m1_axi_rready ||
          m_axi_awvalid || m_axi_wvalid || m_axi_bready) begin
        errors++;
        $display("ERROR cycle %0d: valid or ready high in reset", cycle);
      end
    end
  end

  // Output ports must be known once out of reset, also from a random start.
  always @(posedge clk) begin
    if (rst_n && rst_seen_low == 1'b0 && cycle > 2) begin
      if ($isunknown(
              {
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
              }
          )) begin
        errors++;
        $display("ERROR cycle %0d: unknown handshake output", cycle);
      end
    end
  end

  // WATCHDOG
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
  // BREADY and RREADY stay high. A task that drops one at the end of an access
  // and raises it at the start of the next in the same time step can leave it
  // low, because under Verilator 5.052 the earlier nonblocking write can land
  // last.
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= data;
    s_axil_wstrb   <= 4'hf;
    s_axil_wvalid  <= 1'b1;
    fork
      begin
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_wready);
        s_axil_wvalid <= 1'b0;
      end
    join
    while (!s_axil_bvalid) @(posedge clk);
    expect_eq($sformatf("BRESP of write to %03h", addr), s_axil_bresp, RespOkay);
    @(posedge clk);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    while (!s_axil_rvalid) @(posedge clk);
    data = s_axil_rdata;
    expect_eq($sformatf("RRESP of read of %03h", addr), s_axil_rresp, RespOkay);
    @(posedge clk);
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    reg_read(addr, data);
    expect_eq($sformatf("register %03h", addr), data, expected);
  endtask

  // ---------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------
  // Both the memory model and the reference model get every word.
  function automatic void put32(longint unsigned addr, logic [31:0] data);
    u_mem.write_word(addr, data);
    gxa_ref_mem_write32(addr, data);
  endfunction

  function automatic logic [15:0] random_bf16(real span);
    real value;
    value = span * (real'($urandom_range(2000)) - 1000.0) / 1000.0;
    return 16'(gxa_ref_double_to_bf16(value));
  endfunction

  // BF16 elements, two a word
  function automatic void fill_bf16(longint unsigned addr, int unsigned elements, real span);
    for (int unsigned i = 0; i < elements; i += 2) begin
      put32(addr + 2 * i, {random_bf16(span), random_bf16(span)});
    end
  endfunction

  // FP8 E5M2 elements, four a word, magnitudes from 2^-3 to 2^4
  function automatic void fill_fp8(longint unsigned addr, int unsigned elements);
    for (int unsigned i = 0; i < elements; i += 4) begin
      logic [31:0] word;
      for (int b = 0; b < 4; b++) begin
        word[b*8+:8] = {1'($urandom_range(1)), 7'($urandom_range(7'h30, 7'h4f))};
      end
      put32(addr + i, word);
    end
  endfunction

  function automatic void fill_words(longint unsigned addr, int unsigned bytes, logic [31:0] word);
    for (int unsigned i = 0; i < bytes; i += 4) put32(addr + i, word);
  endfunction

  // ---------------------------------------------------------------------------
  // JOBS
  // ---------------------------------------------------------------------------
  int unsigned jobs_posted = 0;
  int unsigned records_seen = 0;

  function automatic desc_t make_desc(int unsigned index, int unsigned queries, int unsigned heads,
                                      int unsigned dim, int unsigned neighbors, int unsigned tokens,
                                      out_fmt_e out_fmt, kv_fmt_e kv_fmt = KvBf16,
                                      mode_e mode = ModeAttention);
    desc_t d;
    longint unsigned region;
    int unsigned footprint;
    int unsigned chunks;

    region = DataBase + RegionSpan * index;
    footprint = int'(row_footprint(kv_fmt, 8'(dim)));
    chunks = neighbors + 2;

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
    d.kv_fmt = kv_fmt;
    d.out_fmt = out_fmt;
    d.mode = mode;
    d.row_stride = footprint;
    d.value_offset = tokens * footprint;
    d.head_stride = 2 * tokens * footprint;
    d.chunk_stride = heads * 2 * tokens * footprint;
    d.score_scale = 32'h3e80_0000;  // 0.25
    d.table_bound = chunks;
    d.tag = 32'h5a00_0000 | index;
    d.out_size = 64'(heads * ((mode == ModeAttention) ? queries : 1) * dim *
                     ((out_fmt == OutFp32) ? 4 : 2));
    return d;
  endfunction

  function automatic void load_job(int unsigned ring_index, desc_t d);
    logic [31:0] words[32];
    int unsigned chunks;
    int unsigned rows;

    desc_words(d, words);
    foreach (words[i]) put32(JobRingBase + 128 * ring_index + 4 * i, words[i]);

    // queries [head][query][dim]
    fill_bf16(d.query_base, 32'(d.head_count) * d.query_count * d.head_dim, 2.0);

    // neighbor list, distinct chunks in a shuffled order, no bias
    for (int unsigned n = 0; n < d.nbr_count; n++) begin
      put32(d.nbr_base + 8 * n, (n * 7 + 1) % d.table_bound);
      put32(d.nbr_base + 8 * n + 4, 32'h0);
    end

    // key and value rows of every chunk below the bound
    chunks = d.table_bound;
    rows   = 32'(d.chunk_len);
    for (int unsigned c = 0; c < chunks; c++) begin
      for (int unsigned h = 0; h < d.head_count; h++) begin
        for (int unsigned r = 0; r < rows; r++) begin
          longint unsigned row_addr;
          row_addr = d.table_base + c * d.chunk_stride + h * d.head_stride + r * d.row_stride;
          if (d.kv_fmt == KvBf16) begin
            fill_bf16(row_addr, d.head_dim, 2.0);
            fill_bf16(row_addr + d.value_offset, d.head_dim, 4.0);
          end else begin
            fill_fp8(row_addr, d.head_dim);
            fill_fp8(row_addr + d.value_offset, d.head_dim);
          end
        end
      end
    end

    fill_words(d.out_base, int'(d.out_size), OutFill);
  endfunction

  task automatic run_job(string name, desc_t d);
    int unsigned ring_index;
    int unsigned cpl_index;
    longint unsigned record_addr;
    logic [31:0] word0;
    logic expected_phase;
    int unsigned failures;
    int unsigned out_words;
    longint unsigned start_cycle;

    ring_index = jobs_posted % (1 << RingLog2);
    cpl_index = records_seen % (1 << RingLog2);
    expected_phase = ((records_seen >> RingLog2) % 2) == 0;
    record_addr = CplRingBase + 64 * cpl_index;

    gxa_ref_reset();
    load_job(ring_index, d);
    u_mem.add_window(d.out_base, d.out_size);
    void'(gxa_ref_run(JobRingBase + 128 * ring_index, 0));

    start_cycle = cycle;
    jobs_posted++;
    reg_write(RegJobTail, jobs_posted % (1 << RingLog2));

    // the record is the last write of the job
    do begin
      @(posedge clk);
      word0 = u_mem.read_word(record_addr);
    end while (word0[16] != expected_phase);
    last_progress = cycle;
    records_seen++;

    expect_eq({name, ": status"}, word0[7:0], gxa_ref_status());
    expect_eq({name, ": detail"}, word0[15:8], gxa_ref_detail());
    expect_eq({name, ": word 0 upper bits"}, word0[31:17], 0);
    expect_eq({name, ": sequence"}, u_mem.read_word(record_addr + 4), jobs_posted - 1);
    expect_eq({name, ": tag"}, u_mem.read_word(record_addr + 8), gxa_ref_tag());
    expect_eq({name, ": ring index and no-context mask"}, u_mem.read_word(record_addr + 12), {
              16'(gxa_ref_no_context_mask()), 16'(ring_index)});
    expect_eq({name, ": masked neighbors"}, u_mem.read_word(record_addr + 16),
              gxa_ref_masked_neighbors());
    expect_eq({name, ": masked rows"}, u_mem.read_word(record_addr + 20), gxa_ref_masked_rows());
    for (int w = 6; w < 16; w++) begin
      expect_eq({name, ": record zero word"}, u_mem.read_word(record_addr + 4 * w), 0);
    end

    // output against the reference model
    out_words = gxa_ref_out_bytes() / 4;
    for (int unsigned i = 0; i < out_words; i++) begin
      gxa_ref_dut_write32(i, u_mem.read_word(d.out_base + 4 * i));
    end
    failures = gxa_ref_check(1);
    if (failures != 0) begin
      errors++;
      $display("ERROR %s: %0d output elements fail the reference check", name, failures);
    end

    // The tail, counters and interrupt move when the record's write response
    // returns, which the memory model can hold back for many cycles after the
    // record is visible.
    for (int wait_cycles = 0; wait_cycles < 1000 && !irq; wait_cycles++) @(posedge clk);
    repeat (2) @(posedge clk);
    reg_expect(RegCplTail, records_seen % (1 << RingLog2));
    reg_expect(RegCntJobs, records_seen);
    reg_expect(RegCntErrors, 0);
    reg_expect(RegIrqStatus, 32'h1);
    expect_eq({name, ": irq"}, irq, 1);
    reg_write(RegIrqStatus, 32'h1);
    reg_expect(RegIrqStatus, 32'h0);
    reg_write(RegCplHead, records_seen % (1 << RingLog2));

    $display("%s: status %0d, %0d cycles, %0d elements, %0d beyond 1 ulp, worst %.3f of the bound",
             name, word0[7:0], cycle - start_cycle, gxa_ref_stat_elements(),
             gxa_ref_stat_ulp_misses(), gxa_ref_stat_worst_error());
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    rd_cfg_t rd_cfg;
    wr_cfg_t wr_cfg;

    gxa_ref_reset();
    rd_cfg = rd_cfg_default();
    rd_cfg.latency_min = 20;
    rd_cfg.latency_max = 60;
    rd_cfg.out_of_order = 1'b1;
    rd_cfg.interleave = 1'b1;
    rd_cfg.arready_stall = 10;
    rd_cfg.rvalid_stall = 10;
    u_mem.set_read_config(0, rd_cfg);
    u_mem.set_read_config(1, rd_cfg);
    wr_cfg = wr_cfg_default();
    wr_cfg.latency_min = 4;
    wr_cfg.latency_max = 20;
    wr_cfg.awready_stall = 10;
    wr_cfg.wready_stall = 10;
    u_mem.set_write_config(wr_cfg);
    u_mem.add_window(CplRingBase, 64 << RingLog2);

    repeat (8) @(posedge clk);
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

    run_job("bf16 1q 1h d32", make_desc(0, 1, 1, 32, 1, 5, OutBf16));
    run_job("bf16 8q 2h d64", make_desc(1, 8, 2, 64, 2, 20, OutBf16));
    run_job("bf16 64q d128 2x64", make_desc(2, 64, 1, 128, 2, 64, OutBf16));
    run_job("fp32 out 8q 2h d128", make_desc(3, 8, 2, 128, 3, 40, OutFp32));
    run_job("e5m2 9q 2h d64", make_desc(4, 9, 2, 64, 3, 30, OutFp32, KvFp8E5m2));
    run_job("pooled max 2h d96", make_desc(5, 1, 2, 96, 2, 70, OutFp32, KvBf16, ModePoolMax));
    run_job("pooled mean 1h d32", make_desc(6, 1, 1, 32, 4, 17, OutBf16, KvBf16, ModePoolMean));

    reg_expect(RegStatus, 32'h0);
    u_mem.report();
    expect_eq("memory model rule violations", u_mem.violations, 0);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
