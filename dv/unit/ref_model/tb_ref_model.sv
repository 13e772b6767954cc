// Directed jobs through the reference model over DPI, against hand-computed results.
module tb_ref_model;
  import gxa_pkg::*;
  import gxa_ref_pkg::*;

  localparam int unsigned WatchdogCycles = 100_000;
  localparam longint unsigned DescAddr = 64'h0000_8000;
  localparam longint unsigned QueryBase = 64'h0001_0000;
  localparam longint unsigned NbrBase = 64'h0002_0000;
  localparam longint unsigned TableBase = 64'h0010_0000;
  localparam longint unsigned OutBase = 64'h0020_0000;
  localparam int unsigned ChunkStride = 'h1000;
  localparam int unsigned HeadStride = 'h800;
  localparam int unsigned ValueOffset = 'h8_0000;
  localparam int unsigned KscaleOffset = 'h400;
  localparam int unsigned VscaleOffset = 'h600;
  localparam int Dim = 32;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned cycles;
  int unsigned errors;
  int unsigned cases;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WatchdogCycles) $fatal(1, "watchdog expired after %0d cycles", cycles);
  end

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %s", what);
  endfunction

  // HELPERS
  // FP32 bits of a value that FP32 holds exactly, worked out from the FP64
  // encoding so that the expected words do not come from the model.
  function automatic logic [31:0] exact_fp32(real value);
    logic [63:0] bits = $realtobits(value);
    int exponent;
    if (value == 0.0) return {bits[63], 31'd0};
    exponent = int'(bits[62:52]) - 1023 + 127;
    if (bits[28:0] != 0 || exponent < 1 || exponent > 254)
      fail($sformatf("test value %f is not an FP32 normal", value));
    return {bits[63], 8'(exponent), bits[51:29]};
  endfunction

  function automatic logic [15:0] exact_bf16(real value);
    logic [31:0] bits = exact_fp32(value);
    if (bits[15:0] != 0) fail($sformatf("test value %f is not a BF16 value", value));
    return bits[31:16];
  endfunction

  function automatic void write8(longint unsigned addr, logic [7:0] value);
    longint unsigned word_addr = addr & ~64'h3;
    logic [31:0] word = gxa_ref_mem_read32(word_addr);
    word[int'(addr[1:0])*8+:8] = value;
    gxa_ref_mem_write32(word_addr, word);
  endfunction

  function automatic longint unsigned row_addr(int chunk, int head, int row, bit value);
    return TableBase + longint'(chunk) * ChunkStride + longint'(head) * HeadStride +
        longint'(row) * 64 + (value ? longint'(ValueOffset) : 0);
  endfunction

  function automatic void put_row(longint unsigned addr, real values[Dim]);
    for (int d = 0; d < Dim; d++) ref_write16(addr + 2 * longint'(d), exact_bf16(values[d]));
  endfunction

  function automatic void put_query(int head, int query, real values[Dim]);
    put_row(QueryBase + 64'(head + query) * Dim * 2, values);
  endfunction

  function automatic void put_neighbor(int entry, int index, real bias);
    gxa_ref_mem_write32(NbrBase + 8 * longint'(entry), index);
    gxa_ref_mem_write32(NbrBase + 8 * longint'(entry) + 4, exact_fp32(bias));
  endfunction

  function automatic desc_t base_desc();
    desc_t d;
    d.query_base = QueryBase;
    d.nbr_base = NbrBase;
    d.table_base = TableBase;
    d.out_base = OutBase;
    d.out_size = 1 * 1 * Dim * 4;
    d.chunk_stride = ChunkStride;
    d.head_stride = HeadStride;
    d.row_stride = 64;
    d.value_offset = ValueOffset;
    d.kscale_offset = KscaleOffset;
    d.vscale_offset = VscaleOffset;
    d.score_scale = Fp32One;
    d.table_bound = 4;
    d.tag = 32'h77;
    d.query_count = 1;
    d.head_count = 1;
    d.head_dim = 8'(Dim);
    d.nbr_count = 1;
    d.chunk_len = 1;
    d.kv_fmt = KvBf16;
    d.out_fmt = OutFp32;
    d.mode = ModeAttention;
    d.bias_en = 1'b0;
    d.nan_propagate = 1'b0;
    return d;
  endfunction

  function automatic void expect_result(string name, logic [7:0] status, logic [7:0] detail,
                                        int neighbors, int rows, int no_context);
    cases++;
    if (gxa_ref_status() != int'(status) || gxa_ref_detail() != int'(detail))
      fail($sformatf(
           "%s: status %0d detail %0d, expected %0d and %0d",
           name,
           gxa_ref_status(),
           gxa_ref_detail(),
           status,
           detail
           ));
    if (neighbors >= 0 && gxa_ref_masked_neighbors() != neighbors)
      fail($sformatf(
           "%s: %0d masked neighbors, expected %0d", name, gxa_ref_masked_neighbors(), neighbors));
    if (rows >= 0 && gxa_ref_masked_rows() != rows)
      fail($sformatf("%s: %0d masked rows, expected %0d", name, gxa_ref_masked_rows(), rows));
    if (no_context >= 0 && gxa_ref_no_context_mask() != no_context)
      fail($sformatf(
           "%s: no-context mask %h, expected %h", name, gxa_ref_no_context_mask(), no_context));
  endfunction

  function automatic void expect_fp32(string name, real values[Dim], int row);
    for (int d = 0; d < Dim; d++) begin
      int unsigned got = gxa_ref_out_word(row * Dim + d);
      if (got != exact_fp32(values[d]))
        fail($sformatf(
             "%s: word %0d is %h, expected %h", name, row * Dim + d, got, exact_fp32(values[d])));
    end
  endfunction

  function automatic void expect_bf16(string name, real values[Dim]);
    for (int d = 0; d < Dim; d += 2) begin
      int unsigned got = gxa_ref_out_word(d / 2);
      logic [31:0] want = {exact_bf16(values[d+1]), exact_bf16(values[d])};
      if (got != want) fail($sformatf("%s: word %0d is %h, expected %h", name, d / 2, got, want));
    end
  endfunction

  function automatic void run_expect_invalid(string name, desc_t d, logic [7:0] detail);
    gxa_ref_fault_clear();
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result(name, StatusDescInvalid, detail, 0, 0, 0);
    if (gxa_ref_out_bytes() != 0) fail($sformatf("%s: output expected none", name));
    if (gxa_ref_tag() != d.tag) fail($sformatf("%s: tag %h", name, gxa_ref_tag()));
  endfunction

  // One neighbor, one row, keys and queries plain: the job of several cases.
  function automatic void setup_one_token();
    real q[Dim];
    real k[Dim];
    real v[Dim];
    gxa_ref_reset();
    for (int d = 0; d < Dim; d++) begin
      q[d] = 1.0;
      k[d] = 0.5;
      v[d] = real'(d) - 8.0;
    end
    put_query(0, 0, q);
    put_neighbor(0, 2, 0.0);
    put_row(row_addr(2, 0, 0, 0), k);
    put_row(row_addr(2, 0, 0, 1), v);
    ref_write_desc(DescAddr, base_desc());
  endfunction

  // CASES
  real q[Dim];
  real k[Dim];
  real v[Dim];
  real want[Dim];
  desc_t d;
  logic [31:0] words[32];
  int failures;

  initial begin
    // one token: the output is its value row
    setup_one_token();
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("one token", StatusOk, 0, 0, 0, 0);
    for (int i = 0; i < Dim; i++) want[i] = real'(i) - 8.0;
    expect_fp32("one token", want, 0);
    if (gxa_ref_tag() != 32'h77) fail("one token: tag");
    if (gxa_ref_out_bytes() != Dim * 4) fail("one token: output size");

    // a value inside the accuracy bound but outside its column's range fails
    for (int i = 0; i < Dim; i++) gxa_ref_dut_write32(i, exact_fp32(want[i]));
    gxa_ref_dut_write32(20, exact_fp32(want[20] + 0.03125));
    failures = gxa_ref_check(0);
    if (failures != 1) fail($sformatf("range check: %0d failures, 1 expected", failures));

    // equal scores: the mean of the value rows
    gxa_ref_reset();
    d = base_desc();
    d.chunk_len = 4;
    for (int i = 0; i < Dim; i++) begin
      q[i] = 0.75;
      k[i] = 0.0;
    end
    put_query(0, 0, q);
    put_neighbor(0, 1, 0.0);
    for (int r = 0; r < 4; r++) begin
      for (int i = 0; i < Dim; i++) v[i] = real'(r * 4 + i % 4);
      put_row(row_addr(1, 0, r, 0), k);
      put_row(row_addr(1, 0, r, 1), v);
    end
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("equal scores", StatusOk, 0, 0, 0, 0);
    for (int i = 0; i < Dim; i++) want[i] = 6.0 + real'(i % 4);
    expect_fp32("equal scores", want, 0);

    // checks against the model: exact output passes, a perturbed one fails
    for (int i = 0; i < Dim; i++) gxa_ref_dut_write32(i, exact_fp32(want[i]));
    failures = gxa_ref_check(1);
    if (failures != 0) fail($sformatf("check: exact output gave %0d failures", failures));
    // max |V| is 15, so the bound is 15 x 2^-9, about 0.0293
    gxa_ref_dut_write32(3, exact_fp32(want[3] + 0.03125));
    gxa_ref_dut_write32(5, 32'h7fc0_0000);
    gxa_ref_dut_write32(7, exact_fp32(want[7] + 0.0234375));
    failures = gxa_ref_check(0);
    if (failures != 2)
      fail($sformatf("check: perturbed output gave %0d failures, 2 expected", failures));

    // one score 60 above the rest: the output is that row's values
    gxa_ref_reset();
    d = base_desc();
    d.chunk_len = 8;
    d.out_fmt = OutBf16;
    d.out_size = Dim * 2;
    for (int i = 0; i < Dim; i++) q[i] = (i == 0) ? 1.0 : 0.0;
    put_query(0, 0, q);
    put_neighbor(0, 3, 0.0);
    for (int r = 0; r < 8; r++) begin
      for (int i = 0; i < Dim; i++) begin
        k[i] = (i == 0 && r == 5) ? 60.0 : 0.0;
        v[i] = real'(r) + 0.25 * real'(i);
      end
      put_row(row_addr(3, 0, r, 0), k);
      put_row(row_addr(3, 0, r, 1), v);
    end
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("one score far above", StatusOk, 0, 0, 0, 0);
    for (int i = 0; i < Dim; i++) want[i] = 5.0 + 0.25 * real'(i);
    expect_bf16("one score far above", want);

    // every neighbor masked by its index: NO_CONTEXT and zeros for both heads
    gxa_ref_reset();
    d = base_desc();
    d.head_count = 2;
    d.nbr_count = 3;
    d.out_size = 2 * Dim * 4;
    put_neighbor(0, 4, 0.0);
    put_neighbor(1, 5, 0.0);
    put_neighbor(2, 100, 0.0);
    for (int i = 0; i < Dim; i++) q[i] = 1.0;
    put_query(0, 0, q);
    put_query(1, 0, q);
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("all masked", StatusNoContext, 0, 6, 0, 3);
    for (int i = 0; i < Dim; i++) want[i] = 0.0;
    expect_fp32("all masked", want, 0);
    expect_fp32("all masked", want, 1);

    // index equal to the bound masks only that neighbor
    setup_one_token();
    d = base_desc();
    d.nbr_count = 2;
    put_neighbor(0, 4, 0.0);
    put_neighbor(1, 2, 0.0);
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("index at bound", StatusOk, 0, 1, 0, 0);
    for (int i = 0; i < Dim; i++) want[i] = real'(i) - 8.0;
    expect_fp32("index at bound", want, 0);

    // one malformed field per detail code
    setup_one_token();
    desc_words(base_desc(), words);
    words['h7c/4] = 32'h0100_0000;
    ref_write_words(DescAddr, words);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("reserved byte", StatusDescInvalid, DetailReserved, 0, 0, 0);
    desc_words(base_desc(), words);
    words[DescOffFormat/4][9] = 1'b1;
    ref_write_words(DescAddr, words);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("reserved format bit", StatusDescInvalid, DetailReserved, 0, 0, 0);

    d = base_desc();
    d.query_count = 0;
    run_expect_invalid("query count 0", d, DetailQueryCount);
    d.query_count = 65;
    run_expect_invalid("query count 65", d, DetailQueryCount);
    d = base_desc();
    d.mode = ModePoolSum;
    d.query_count = 0;
    run_expect_invalid("query count 0 pooled", d, DetailQueryCount);
    d = base_desc();
    d.head_count = 17;
    run_expect_invalid("head count 17", d, DetailHeadCount);
    d = base_desc();
    d.head_dim = 48;
    run_expect_invalid("head dimension 48", d, DetailHeadDim);
    d = base_desc();
    d.nbr_count = 33;
    run_expect_invalid("neighbor count 33", d, DetailNbrCount);
    d = base_desc();
    d.chunk_len = 257;
    run_expect_invalid("chunk length 257", d, DetailChunkLen);
    d.chunk_len = 0;
    run_expect_invalid("chunk length 0", d, DetailChunkLen);
    d = base_desc();
    d.kv_fmt = kv_fmt_e'(3'd4);
    run_expect_invalid("format 4", d, DetailKvFormat);
    d = base_desc();
    d.score_scale = 32'h8000_0000;
    run_expect_invalid("scale -0", d, DetailScoreScale);
    d.score_scale = 32'h7fc0_0000;
    run_expect_invalid("scale NaN", d, DetailScoreScale);
    d = base_desc();
    d.query_base = QueryBase + 32;
    run_expect_invalid("query base", d, DetailQueryAlign);
    d = base_desc();
    d.nbr_base = NbrBase + 8;
    run_expect_invalid("neighbor base", d, DetailNbrAlign);
    d = base_desc();
    d.row_stride = 0;
    run_expect_invalid("row stride 0", d, DetailTableAlign);
    d = base_desc();
    d.head_dim = 128;
    d.out_size = 128 * 4;
    d.row_stride = 128;
    run_expect_invalid("row stride below footprint", d, DetailTableAlign);
    d = base_desc();
    d.kv_fmt = KvInt8;
    d.vscale_offset = VscaleOffset + 4;
    run_expect_invalid("scale offset", d, DetailScaleAlign);
    d = base_desc();
    d.out_base = OutBase + 16;
    run_expect_invalid("output base", d, DetailOutAlign);
    d = base_desc();
    d.out_size = Dim * 4 - 1;
    run_expect_invalid("output size", d, DetailOutSize);

    // check order: the first failing check gives the detail
    d = base_desc();
    d.query_count = 0;
    d.out_base = OutBase + 16;
    run_expect_invalid("query count before output base", d, DetailQueryCount);
    d = base_desc();
    d.kv_fmt = kv_fmt_e'(3'd5);
    d.table_base = TableBase + 32;
    run_expect_invalid("format before table", d, DetailKvFormat);

    // fields that only some modes or formats check
    setup_one_token();
    d = base_desc();
    d.mode = ModePoolMax;
    d.score_scale = '0;
    d.query_base = QueryBase + 2;
    d.kscale_offset = 3;
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("pooled ignores scale and query base", StatusOk, 0, 0, 0, 0);

    // descriptor read errors win over the checks
    setup_one_token();
    gxa_ref_fault_add(DescAddr + 64, 64, 3);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("descriptor poison", StatusDescReadError, 3, 0, 0, 0);
    if (gxa_ref_tag() != 0) fail("descriptor poison: tag must be 0");
    gxa_ref_fault_clear();
    gxa_ref_fault_add(DescAddr, 64, 1);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("descriptor SLVERR", StatusDescReadError, 1, 0, 0, 0);
    gxa_ref_fault_clear();
    gxa_ref_fault_add(DescAddr, 64, 4);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("descriptor unanswered", StatusDescReadError, 4, 0, 0, 0);
    d = base_desc();
    d.query_count = 0;
    ref_write_desc(DescAddr, d);
    gxa_ref_fault_clear();
    gxa_ref_fault_add(DescAddr + 64, 64, 2);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("descriptor DECERR and invalid", StatusDescReadError, 2, 0, 0, 0);

    // query read error, abort and timeouts
    setup_one_token();
    gxa_ref_fault_add(QueryBase, 64, 2);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("query DECERR", StatusQueryReadError, 2, -1, -1, -1);
    if ((gxa_ref_unsure() & UnsureCounts) == 0) fail("query DECERR: counts must be unspecified");
    gxa_ref_fault_clear();
    void'(gxa_ref_run(DescAddr, 1));
    expect_result("aborted", StatusAborted, 0, -1, -1, -1);
    d = base_desc();
    d.nbr_base = NbrBase + 8;
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 1));
    expect_result("aborted but invalid", StatusDescInvalid, DetailNbrAlign, 0, 0, 0);
    setup_one_token();
    gxa_ref_fault_add(row_addr(2, 0, 0, 1), 64, 4);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("value row unanswered", StatusTimeout, 1, -1, -1, -1);
    gxa_ref_fault_clear();
    gxa_ref_fault_add(row_addr(2, 0, 0, 0), 64, 4);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("key row unanswered", StatusTimeout, 0, -1, -1, -1);

    // write error: the job runs to its end and reports its counts
    setup_one_token();
    gxa_ref_fault_add(OutBase, 64, 6);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("write DECERR", StatusWriteError, 3, 0, 0, 0);
    if (gxa_ref_out_bytes() != Dim * 4) fail("write DECERR: output expected");

    // row masks: poison on a value row and a NaN key under each NaN policy
    gxa_ref_reset();
    d = base_desc();
    d.chunk_len = 4;
    for (int i = 0; i < Dim; i++) q[i] = 1.0;
    put_query(0, 0, q);
    put_neighbor(0, 1, 0.0);
    for (int r = 0; r < 4; r++) begin
      for (int i = 0; i < Dim; i++) begin
        k[i] = 0.0;
        v[i] = real'(2 * r + i);
      end
      put_row(row_addr(1, 0, r, 0), k);
      put_row(row_addr(1, 0, r, 1), v);
    end
    ref_write16(row_addr(1, 0, 2, 0) + 14, 16'h7fc0);
    gxa_ref_fault_add(row_addr(1, 0, 1, 1), 64, 3);
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("masked rows", StatusOk, 0, 0, 2, 0);
    for (int i = 0; i < Dim; i++) want[i] = 3.0 + real'(i);
    expect_fp32("masked rows", want, 0);
    d.nan_propagate = 1'b1;
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("NaN passed on", StatusNonfiniteInput, 0, 0, 1, 0);
    if (gxa_ref_out_word(0) != 32'h7fc0_0000) fail("NaN passed on: output expected NaN");
    gxa_ref_fault_clear();
    gxa_ref_fault_add(row_addr(1, 0, 2, 1), 64, 1);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("NaN in a row masked by its value", StatusOk, 0, 0, 1, 0);

    // non-finite query element: that query's row is NaN
    setup_one_token();
    ref_write16(QueryBase + 6, 16'hff80);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("query -Inf", StatusNonfiniteInput, 0, 0, 0, 0);
    if (gxa_ref_out_word(5) != 32'h7fc0_0000) fail("query -Inf: output expected NaN");

    // score overflow from finite operands
    setup_one_token();
    d = base_desc();
    d.score_scale = 32'h7f00_0000;
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("score overflow", StatusNonfiniteResult, 0, 0, 0, 0);

    // INT8: a zero value scale masks the neighbor for the head
    gxa_ref_reset();
    d = base_desc();
    d.kv_fmt = KvInt8;
    d.chunk_len = 2;
    d.nbr_count = 2;
    for (int i = 0; i < Dim; i++) q[i] = 1.0;
    put_query(0, 0, q);
    put_neighbor(0, 0, 0.0);
    put_neighbor(1, 1, 0.0);
    for (int c = 0; c < 2; c++) begin
      for (int r = 0; r < 2; r++) begin
        for (int i = 0; i < Dim; i++) write8(row_addr(c, 0, r, 1) + longint'(i), 8'(r + 1));
        gxa_ref_mem_write32(row_addr(c, 0, 0, 0) + 64'(KscaleOffset) + 4 * longint'(r), Fp32One);
        gxa_ref_mem_write32(row_addr(c, 0, 0, 0) + 64'(VscaleOffset) + 4 * longint'(r),
                            32'h3f00_0000);
      end
    end
    gxa_ref_mem_write32(row_addr(1, 0, 0, 0) + 64'(VscaleOffset) + 4, 32'h8000_0000);
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("INT8 zero scale", StatusOk, 0, 1, 0, 0);
    for (int i = 0; i < Dim; i++) want[i] = 0.75;
    expect_fp32("INT8 zero scale", want, 0);

    // pooled sum, mean and max of all-negative columns, with the queries unreadable
    gxa_ref_reset();
    d = base_desc();
    d.chunk_len = 3;
    put_neighbor(0, 2, 0.0);
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i < Dim; i++) v[i] = -real'(r + 1) - real'(i);
      put_row(row_addr(2, 0, r, 1), v);
    end
    gxa_ref_fault_add(QueryBase, 64, 3);
    d.mode = ModePoolSum;
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("pooled sum", StatusOk, 0, 0, 0, 0);
    for (int i = 0; i < Dim; i++) want[i] = -6.0 - 3.0 * real'(i);
    expect_fp32("pooled sum", want, 0);
    d.mode = ModePoolMean;
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("pooled mean", StatusOk, 0, 0, 0, 0);
    for (int i = 0; i < Dim; i++) want[i] = -2.0 - real'(i);
    expect_fp32("pooled mean", want, 0);
    d.mode = ModePoolMax;
    ref_write_desc(DescAddr, d);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("pooled max", StatusOk, 0, 0, 0, 0);
    for (int i = 0; i < Dim; i++) want[i] = -1.0 - real'(i);
    expect_fp32("pooled max", want, 0);

    // reduced build limits
    setup_one_token();
    gxa_ref_set_reduced(1);
    void'(gxa_ref_run(DescAddr, 0));
    expect_result("reduced one token", StatusOk, 0, 0, 0, 0);
    d = base_desc();
    d.head_dim = 64;
    d.out_size = 64 * 4;
    d.row_stride = 128;
    run_expect_invalid("reduced head dimension 64", d, DetailHeadDim);
    d = base_desc();
    d.query_count = 5;
    run_expect_invalid("reduced query count 5", d, DetailQueryCount);
    gxa_ref_set_reduced(0);

    $display("%0d cases, %0d errors", cases, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
