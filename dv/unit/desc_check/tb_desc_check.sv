// Descriptor checks of gxa_desc_check, one field at a time and in pairs.
module tb_desc_check;
  import gxa_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned DescW = DescBytes * 8;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                desc_valid;
  logic                desc_ready;
  logic [   DescW-1:0] desc_bytes;
  logic [        31:0] desc_seq;
  logic [JobSlotW-1:0] desc_slot;
  logic [        15:0] desc_ring_index;
  logic                desc_read_error;
  logic [         7:0] desc_read_detail;
  logic                desc_retire;

  gxa_job_if job_if ();
  gxa_result_if reject_if ();

  gxa_desc_check u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_bytes      (desc_bytes),
      .desc_seq        (desc_seq),
      .desc_slot       (desc_slot),
      .desc_ring_index (desc_ring_index),
      .desc_read_error (desc_read_error),
      .desc_read_detail(desc_read_detail),
      .job             (job_if),
      .reject          (reject_if),
      .desc_retire     (desc_retire)
  );

  // ---------------------------------------------------------------------------
  // DESCRIPTOR BUILDING
  // ---------------------------------------------------------------------------
  typedef logic [DescW-1:0] bytes_t;

  function automatic bytes_t put(bytes_t d, int unsigned offset, int unsigned bits,
                                 logic [63:0] value);
    for (int i = 0; i < bits; i++) d[offset*8+i] = value[i];
    return d;
  endfunction

  function automatic logic [63:0] get(bytes_t d, int unsigned offset, int unsigned bits);
    logic [63:0] v;
    v = '0;
    for (int i = 0; i < bits; i++) v[i] = d[offset*8+i];
    return v;
  endfunction

  // fields of the shape and format words
  function automatic bytes_t put_bits(bytes_t d, int unsigned offset, int unsigned lsb,
                                      int unsigned bits, logic [31:0] value);
    for (int i = 0; i < bits; i++) d[offset*8+lsb+i] = value[i];
    return d;
  endfunction

  function automatic int unsigned get_bits(bytes_t d, int unsigned offset, int unsigned lsb,
                                           int unsigned bits);
    int unsigned v;
    v = 0;
    for (int i = 0; i < bits; i++) v[i] = d[offset*8+lsb+i];
    return v;
  endfunction

  // A valid attention job: 8 queries, 2 heads of 64, BF16 rows (footprint 128),
  // FP32 output of exactly the needed size.
  function automatic bytes_t base_desc();
    bytes_t d;
    d = '0;
    d = put(d, 'h00, 64, 64'h0000_0001_0000_0040);
    d = put(d, 'h08, 64, 64'h0000_0001_0001_0000);
    d = put(d, 'h10, 64, 64'h0000_0002_0000_0000);
    d = put(d, 'h18, 64, 64'h0000_0003_0000_0000);
    d = put(d, 'h20, 64, 64'd4096);  // 2 x 8 x 64 x 4
    d = put(d, 'h28, 32, 32'h0001_0000);
    d = put(d, 'h2c, 32, 32'h0000_1000);
    d = put(d, 'h30, 32, 32'h0000_0080);
    d = put(d, 'h34, 32, 32'h0000_0800);
    d = put(d, 'h38, 32, 32'h0000_0c00);
    d = put(d, 'h3c, 32, 32'h0000_0d00);
    d = put(d, 'h40, 32, 32'h3e00_0000);  // 0.125
    d = put(d, 'h44, 32, 32'd1000);
    d = put(d, 'h48, 32, 32'hfeed_0001);
    d = put_bits(d, 'h4c, 0, 8, 8);
    d = put_bits(d, 'h4c, 8, 8, 2);
    d = put_bits(d, 'h4c, 16, 8, 64);
    d = put_bits(d, 'h4c, 24, 8, 4);
    d = put_bits(d, 'h50, 0, 9, 16);
    d = put_bits(d, 'h50, 16, 3, 0);
    d = put_bits(d, 'h50, 20, 1, 1);
    d = put_bits(d, 'h50, 24, 2, 0);
    d = put_bits(d, 'h50, 28, 1, 1);
    return d;
  endfunction

  // the base with a grouped shape and room for any output
  function automatic bytes_t grouped_desc(int unsigned heads, int unsigned group_size,
                                          int unsigned queries, int unsigned mode = 0);
    bytes_t d;
    d = base_desc();
    d = put_bits(d, 'h4c, 0, 8, queries);
    d = put_bits(d, 'h4c, 8, 8, heads);
    d = put_bits(d, 'h50, 12, 4, group_size - 1);
    d = put_bits(d, 'h50, 24, 2, mode);
    d = put(d, 'h20, 64, 64'd1 << 30);
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE CHECKS
  // ---------------------------------------------------------------------------
  // Bit n-1 set when check n fails, written from the check table of the
  // interface specification.
  function automatic logic [15:0] ref_fails(bytes_t d);
    logic [15:0] f;
    int unsigned queries, heads, dim, nbrs, chunk, kv, out_fmt, mode, footprint, rows, row_bytes;
    int unsigned group_size;
    logic [31:0] scale;
    logic [63:0] needed;
    bit attention;
    f = '0;
    queries = get_bits(d, 'h4c, 0, 8);
    heads = get_bits(d, 'h4c, 8, 8);
    dim = get_bits(d, 'h4c, 16, 8);
    nbrs = get_bits(d, 'h4c, 24, 8);
    chunk = get_bits(d, 'h50, 0, 9);
    kv = get_bits(d, 'h50, 16, 3);
    out_fmt = get_bits(d, 'h50, 20, 1);
    mode = get_bits(d, 'h50, 24, 2);
    group_size = get_bits(d, 'h50, 12, 4) + 1;
    attention = (mode == 0);
    scale = get(d, 'h40, 32);

    for (int b = 'h54; b < 'h80; b++) if (get(d, b, 8) != 0) f[0] = 1;
    for (int i = 0; i < 32; i++) begin
      if (!(i inside {[0 : 8], [12 : 18], 20, 24, 25, 28, 29}) && get_bits(d, 'h50, i, 1)) f[0] = 1;
    end
    f[1] = queries < 1 || queries > MaxQueries;
    f[2] = heads < 1 || heads > MaxHeads;
    f[3] = !(dim == 32 || dim == 64 || dim == 96 || dim == 128) || dim > DimLanes;
    f[4] = nbrs < 1 || nbrs > MaxNeighbors;
    f[5] = chunk < 1 || chunk > MaxChunkLen;
    f[6] = kv > 3;
    f[7] = attention && (scale[30:0] == 0 || scale[30:23] == 8'hff);
    f[8] = attention && get(d, 'h00, 64) % 64 != 0;
    f[9] = get(d, 'h08, 64) % 64 != 0;
    row_bytes = (kv == 0) ? dim * 2 : dim;
    footprint = (row_bytes <= 64) ? 64 : (row_bytes <= 128) ? 128 : 256;
    f[10] = get(d, 'h10, 64) % footprint != 0 || get(d, 'h28, 32) % footprint != 0 ||
        get(d, 'h2c, 32) % footprint != 0 || get(d, 'h30, 32) % footprint != 0 ||
        get(d, 'h34, 32) % footprint != 0 || get(d, 'h30, 32) == 0;
    f[11] = kv == 3 && (get(d, 'h38, 32) % 64 != 0 || get(d, 'h3c, 32) % 64 != 0);
    f[12] = get(d, 'h18, 64) % 64 != 0;
    rows = attention ? queries : 1;
    needed = 64'(heads) * 64'(rows) * 64'(dim) * (out_fmt ? 64'd4 : 64'd2);
    f[13] = get(d, 'h20, 64) < needed;
    f[14] = heads % group_size != 0;
    f[15] = !attention && group_size > 1;
    return f;
  endfunction

  function automatic int unsigned first_fail(logic [15:0] f);
    for (int i = 0; i < 16; i++) if (f[i]) return i + 1;
    return 0;
  endfunction

  // Pass shape by search over the divisors of the group size, largest last
  typedef struct {
    int unsigned heads;
    int unsigned rows;
    int unsigned passes;
    int unsigned group_passes;
  } shape_t;

  function automatic shape_t search_shape(bytes_t d);
    shape_t      shape;
    int unsigned queries, heads, group_size;
    queries = get_bits(d, 'h4c, 0, 8);
    heads = get_bits(d, 'h4c, 8, 8);
    group_size = get_bits(d, 'h50, 12, 4) + 1;
    shape.heads = 1;
    for (int unsigned h = 1; h <= group_size; h++) begin
      if (group_size % h == 0 && h * queries <= StateRows) shape.heads = h;
    end
    shape.rows = shape.heads * queries;
    shape.passes = heads / shape.heads;
    shape.group_passes = group_size / shape.heads;
    return shape;
  endfunction

  // ---------------------------------------------------------------------------
  // ONE FAILING FIELD PER CHECK
  // ---------------------------------------------------------------------------
  // Variant v of a change that makes check n fail on the base descriptor.
  function automatic bytes_t break_check(bytes_t d, int unsigned n, int unsigned v);
    unique case (n)
      1: begin
        if (v % 2 == 0) d = put(d, 'h54 + (v * 7) % 44, 8, 8'h01 << (v % 8));
        else begin
          int unsigned spare[] = '{9, 10, 11, 19, 21, 22, 23, 26, 27, 30, 31};
          d = put_bits(d, 'h50, spare[v%spare.size()], 1, 1);
        end
      end
      2: d = put_bits(d, 'h4c, 0, 8, (v % 2 == 0) ? 0 : MaxQueries + 1 + v);
      3: d = put_bits(d, 'h4c, 8, 8, (v % 2 == 0) ? 0 : MaxHeads + 1 + v);
      4: begin
        int unsigned dims[] = '{0, 16, 31, 33, 48, 65, 100, 127, 129, 160, 192, 255};
        d = put_bits(d, 'h4c, 16, 8, dims[v%dims.size()]);
      end
      5: d = put_bits(d, 'h4c, 24, 8, (v % 2 == 0) ? 0 : MaxNeighbors + 1 + v);
      6: d = put_bits(d, 'h50, 0, 9, (v % 2 == 0) ? 0 : MaxChunkLen + 1 + v);
      7: d = put_bits(d, 'h50, 16, 3, 4 + v % 4);
      8: begin
        logic [31:0] bad[] = '{
            32'h0000_0000,
            32'h8000_0000,
            32'h7f80_0000,
            32'hff80_0000,
            32'h7fc0_0000,
            32'hffff_ffff,
            32'h7f80_0001
        };
        d = put(d, 'h40, 32, bad[v%bad.size()]);
      end
      9: d = put(d, 'h00, 64, get(d, 'h00, 64) + 64'(1 << (v % 6)));
      10: d = put(d, 'h08, 64, get(d, 'h08, 64) + 64'(1 << (v % 6)));
      11: begin
        // an offset of 32 or 1 fails any footprint, 64 only the base's 128
        int unsigned field_offsets[] = '{'h10, 'h28, 'h2c, 'h30, 'h34};
        int unsigned offset;
        int unsigned bits;
        offset = field_offsets[v%5];
        bits   = (offset == 'h10) ? 64 : 32;
        if (v == 5) d = put(d, 'h30, 32, 0);
        else if (v < 5) d = put(d, offset, bits, get(d, offset, bits) + 32);
        else if (v < 10) d = put(d, offset, bits, get(d, offset, bits) + 1);
        else d = put(d, offset, bits, get(d, offset, bits) + 64);
      end
      12: begin
        d = put_bits(d, 'h50, 16, 3, 3);  // INT8, footprint 64
        if (v % 2 == 0) d = put(d, 'h38, 32, get(d, 'h38, 32) + 32'(1 << (v % 6)));
        else d = put(d, 'h3c, 32, get(d, 'h3c, 32) + 32'(1 << (v % 6)));
      end
      13: d = put(d, 'h18, 64, get(d, 'h18, 64) + 64'(1 << (v % 6)));
      14: begin
        if (v % 3 == 0) d = put(d, 'h20, 64, get(d, 'h20, 64) - 1);
        else if (v % 3 == 1) d = put(d, 'h20, 64, 0);
        else begin
          d = put_bits(d, 'h50, 20, 1, 0);  // BF16 output needs half
          d = put(d, 'h20, 64, 64'd2047);
        end
      end
      // the base has 2 heads, so every group size from 3 up fails
      15: d = put_bits(d, 'h50, 12, 4, 2 + v % 14);
      // Pooled output is one row a head, so the size is set to exactly that
      // to leave check 14 able to fail in pairs.
      16: begin
        d = put_bits(d, 'h50, 24, 2, 1 + v % 3);
        d = put_bits(d, 'h50, 12, 4, 1);
        d = put(d, 'h20, 64, 64'd512);
      end
      default: ;
    endcase
    return d;
  endfunction

  // changes that must still pass
  function automatic bytes_t keep_valid(bytes_t d, int unsigned v);
    unique case (v)
      0: d = put_bits(d, 'h4c, 0, 8, 1);
      1: begin
        d = put_bits(d, 'h4c, 0, 8, MaxQueries);
        d = put(d, 'h20, 64, 64'd1 << 30);
      end
      2: begin
        d = put_bits(d, 'h4c, 8, 8, MaxHeads);
        d = put(d, 'h20, 64, 64'd1 << 30);
      end
      3: begin
        d = put_bits(d, 'h4c, 16, 8, 32);
        d = put(d, 'h30, 32, 64);
        d = put(d, 'h34, 32, 64);
      end
      4: begin
        d = put_bits(d, 'h4c, 16, 8, DimLanes);
        d = put(d, 'h20, 64, 64'd1 << 30);
        d = put(d, 'h30, 32, 256);
        d = put(d, 'h34, 32, 256);
      end
      5: d = put_bits(d, 'h4c, 24, 8, MaxNeighbors);
      6: d = put_bits(d, 'h50, 0, 9, MaxChunkLen);
      7: d = put_bits(d, 'h50, 0, 9, 1);
      8: begin
        // pooled: scale and query base are not checked, output is one row a head
        d = put_bits(d, 'h50, 24, 2, 3);
        d = put(d, 'h40, 32, 32'h7fc0_0000);
        d = put(d, 'h00, 64, 64'h3);
        d = put(d, 'h20, 64, 64'd512);  // 2 x 1 x 64 x 4
      end
      9: begin
        d = put_bits(d, 'h50, 16, 3, 1);  // FP8, footprint 64
        d = put(d, 'h30, 32, 64);
        d = put(d, 'h34, 32, 64);
      end
      10: begin
        d = put_bits(d, 'h50, 16, 3, 3);
        d = put(d, 'h38, 32, 32'h40);
        d = put(d, 'h3c, 32, 32'h1_0000);
      end
      11: d = put(d, 'h40, 32, 32'h8000_0001);  // smallest negative subnormal
      12: d = put(d, 'h20, 64, 64'hffff_ffff_ffff_ffff);
      13: d = put_bits(d, 'h50, 29, 1, 1);
      default: ;
    endcase
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // DRIVER AND SCOREBOARD
  // ---------------------------------------------------------------------------
  typedef struct {
    bytes_t      bytes;
    logic [31:0] seq;
    logic [15:0] ring_index;
    bit          read_error;
    logic [7:0]  read_detail;
    int unsigned want_detail;  // 0: passes
    shape_t      want_shape;
    string       name;
  } case_t;

  case_t              pending            [$];
  case_t              sent               [$];
  int unsigned        errors = 0;
  int unsigned        checks = 0;
  int unsigned        cycles = 0;
  int unsigned        passed_jobs = 0;
  int unsigned        rejected = 0;
  int unsigned        two_fail_pairs = 0;
  int unsigned        pooled_pairs = 0;
  int unsigned        grouped_jobs = 0;
  logic        [31:0] next_seq = 0;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic add_case(bytes_t d, string name, int unsigned want, bit read_error = 0,
                          logic [7:0] read_detail = 0);
    case_t c;
    c.bytes = d;
    c.seq = next_seq;
    c.ring_index = 16'(next_seq * 3);
    c.read_error = read_error;
    c.read_detail = read_detail;
    c.want_detail = want;
    c.want_shape = search_shape(d);
    c.name = name;
    next_seq++;
    pending.push_back(c);
  endtask

  // a passing job whose pass shape is given rather than searched for
  task automatic add_shape_case(bytes_t d, string name, shape_t shape);
    add_case(d, name, 0);
    pending[$].want_shape = shape;
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $display("TEST FAILED watchdog after %0d cycles, %0d cases outstanding", cycles,
               sent.size() + pending.size());
      $finish;
    end
  end

  // input side, random gaps
  initial begin
    desc_valid = 1'b0;
    forever begin
      bit taken;
      @(posedge clk);
      taken = desc_valid && desc_ready;
      @(negedge clk);
      if (taken) desc_valid = 1'b0;
      if (!desc_valid && rst_n && pending.size() != 0 && $urandom_range(0, 2) != 0) begin
        case_t c;
        c = pending.pop_front();
        desc_valid = 1'b1;
        desc_bytes = c.bytes;
        desc_seq = c.seq;
        desc_slot = c.seq[JobSlotW-1:0];
        desc_ring_index = c.ring_index;
        desc_read_error = c.read_error;
        desc_read_detail = c.read_detail;
        sent.push_back(c);
      end
    end
  end

  // output side, random stalls on both ports
  initial begin
    job_if.ready = 1'b0;
    reject_if.ready = 1'b0;
    forever begin
      @(negedge clk);
      job_if.ready = ($urandom_range(0, 2) != 0);
      reject_if.ready = ($urandom_range(0, 2) != 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && ((job_if.valid && job_if.ready) || (reject_if.valid && reject_if.ready))) begin
      case_t c;
      checks++;
      if (!desc_retire) fail("desc_retire not pulsed with an outcome");
      if (sent.size() == 0) begin
        fail("outcome with no descriptor sent");
      end else begin
        c = sent.pop_front();
        if (job_if.valid) begin
          passed_jobs++;
          if (c.read_error || c.want_detail != 0) begin
            fail($sformatf("%s: passed, expected detail %0d", c.name, c.want_detail));
          end
          if (job_if.seq !== c.seq || job_if.slot !== c.seq[JobSlotW-1:0] ||
              job_if.ring_index !== c.ring_index) begin
            fail($sformatf("%s: job identity wrong", c.name));
          end
          if (job_if.desc.query_base !== get(
                  c.bytes, 'h00, 64
              ) || job_if.desc.out_size !== get(
                  c.bytes, 'h20, 64
              ) || job_if.desc.table_bound !== get(
                  c.bytes, 'h44, 32
              ) || job_if.desc.tag !== get(
                  c.bytes, 'h48, 32
              ) || job_if.desc.head_dim !== 8'(get_bits(
                  c.bytes, 'h4c, 16, 8
              )) || job_if.desc.nbr_count !== 8'(get_bits(
                  c.bytes, 'h4c, 24, 8
              )) || job_if.desc.chunk_len !== 9'(get_bits(
                  c.bytes, 'h50, 0, 9
              )) || job_if.desc.kv_fmt !== kv_fmt_e'(get_bits(
                  c.bytes, 'h50, 16, 3
              )) || job_if.desc.mode !== mode_e'(get_bits(
                  c.bytes, 'h50, 24, 2
              )) || job_if.desc.bias_en !== get_bits(
                  c.bytes, 'h50, 28, 1
              ) || job_if.desc.nan_propagate !== get_bits(
                  c.bytes, 'h50, 29, 1
              ) || job_if.desc.vscale_offset !== get(
                  c.bytes, 'h3c, 32
              ) || job_if.desc.group_size_m1 !== 4'(get_bits(
                  c.bytes, 'h50, 12, 4
              ))) begin
            fail($sformatf("%s: decoded fields wrong", c.name));
          end
          if (job_if.desc.group_size_m1 != 0) grouped_jobs++;
          if (job_if.desc.pass_heads !== 5'(c.want_shape.heads) ||
              job_if.desc.pass_rows !== 8'(c.want_shape.rows) ||
              job_if.desc.pass_count !== 5'(c.want_shape.passes) ||
              job_if.desc.group_passes !== 5'(c.want_shape.group_passes)) begin
            fail($sformatf(
                 "%s: pass shape %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                 c.name,
                 job_if.desc.pass_heads,
                 job_if.desc.pass_rows,
                 job_if.desc.pass_count,
                 job_if.desc.group_passes,
                 c.want_shape.heads,
                 c.want_shape.rows,
                 c.want_shape.passes,
                 c.want_shape.group_passes
                 ));
          end
        end else begin
          rejected++;
          if (reject_if.slot !== c.seq[JobSlotW-1:0] || reject_if.result.seq !== c.seq ||
              reject_if.result.ring_index !== c.ring_index) begin
            fail($sformatf("%s: reject identity wrong", c.name));
          end
          if (reject_if.result.masked_neighbors !== '0 || reject_if.result.masked_rows !== '0 ||
              reject_if.result.no_context_mask !== '0) begin
            fail($sformatf("%s: counts not zero", c.name));
          end
          if (c.read_error) begin
            if (reject_if.result.status !== StatusDescReadError ||
                reject_if.result.detail !== c.read_detail || reject_if.result.tag !== '0) begin
              fail($sformatf(
                   "%s: read error reported as %0d/%0d",
                   c.name,
                   reject_if.result.status,
                   reject_if.result.detail
                   ));
            end
          end else begin
            if (reject_if.result.status !== StatusDescInvalid ||
                reject_if.result.detail !== 8'(c.want_detail)) begin
              fail($sformatf(
                   "%s: status %0d detail %0d, expected DESC_INVALID detail %0d",
                   c.name,
                   reject_if.result.status,
                   reject_if.result.detail,
                   c.want_detail
                   ));
            end
            if (reject_if.result.tag !== get(c.bytes, 'h48, 32))
              fail($sformatf("%s: tag wrong", c.name));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    bytes_t d;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // the base descriptor and its passing variants
    d = base_desc();
    if (ref_fails(d) != 0) fail("base descriptor fails the reference checks");
    add_case(d, "base", 0);
    for (int v = 0; v < 14; v++) begin
      d = keep_valid(base_desc(), v);
      if (ref_fails(d) != 0) fail($sformatf("passing variant %0d fails the reference checks", v));
      add_case(d, $sformatf("pass %0d", v), 0);
    end

    // one failing field at a time
    for (int n = 1; n <= 16; n++) begin
      for (int v = 0; v < 12; v++) begin
        d = break_check(base_desc(), n, v);
        if (first_fail(ref_fails(d)) != n) begin
          fail($sformatf(
               "check %0d variant %0d: reference gives %0d", n, v, first_fail(ref_fails(d))));
        end
        add_case(d, $sformatf("check %0d variant %0d", n, v), n);
      end
    end

    // Two failing fields: the lower detail wins. The score scale and query
    // base are not checked in pooled mode, so with check 16 those two pairs
    // are run but expect detail 16.
    for (int a = 1; a <= 16; a++) begin
      for (int b = a + 1; b <= 16; b++) begin
        for (int v = 0; v < 2; v++) begin
          logic [15:0] f;
          int unsigned want;
          d = break_check(break_check(base_desc(), b, v), a, v);
          f = ref_fails(d);
          want = a;
          if (b == 16 && a inside {8, 9}) begin
            want = 16;
            pooled_pairs++;
          end
          if (f[a-1] && f[b-1]) two_fail_pairs++;
          if (first_fail(f) != want)
            fail($sformatf("pair %0d+%0d: reference gives %0d", a, b, first_fail(f)));
          add_case(d, $sformatf("pair %0d+%0d variant %0d", a, b, v), want);
        end
      end
    end

    // pass shapes of the examples in the grouped-query attention contract
    begin
      typedef struct {
        int unsigned heads;
        int unsigned group_size;
        int unsigned queries;
        shape_t      shape;
      } example_t;
      automatic example_t examples[] = '{
          '{16, 8, 8, '{8, 64, 2, 1}},
          '{16, 16, 8, '{8, 64, 2, 2}},
          '{12, 3, 5, '{3, 15, 4, 1}},
          '{16, 8, 9, '{4, 36, 4, 2}},
          '{16, 4, 20, '{2, 40, 8, 2}},
          '{15, 5, 20, '{1, 20, 15, 5}},
          '{16, 16, 1, '{16, 16, 1, 1}},
          '{16, 16, 64, '{1, 64, 16, 16}},
          '{16, 2, 33, '{1, 33, 16, 2}},
          '{16, 1, 8, '{1, 8, 16, 1}},
          '{7, 1, 64, '{1, 64, 7, 1}}
      };
      foreach (examples[i]) begin
        d = grouped_desc(examples[i].heads, examples[i].group_size, examples[i].queries);
        add_shape_case(d, $sformatf("example H%0d G%0d Nq%0d", examples[i].heads,
                                    examples[i].group_size, examples[i].queries),
                       examples[i].shape);
      end

      // pooled with G = 1 keeps one head a pass
      d = put_bits(grouped_desc(2, 1, 8), 'h50, 24, 2, 2);
      add_shape_case(d, "pooled G1", '{1, 8, 2, 1});
    end

    // malformed grouped descriptors, expected detail given
    add_case(grouped_desc(12, 8, 8), "H12 G8", 15);
    add_case(grouped_desc(2, 3, 8), "H2 G3", 15);
    add_case(grouped_desc(16, 3, 4), "H16 G3", 15);
    add_case(grouped_desc(15, 2, 4), "H15 G2", 15);
    add_case(grouped_desc(16, 16, 64, 1), "H16 G16 sum", 16);
    add_case(grouped_desc(2, 2, 8, 2), "H2 G2 mean", 16);
    add_case(grouped_desc(4, 2, 1, 3), "H4 G2 max", 16);
    add_case(grouped_desc(3, 2, 8, 1), "H3 G2 sum, both new checks", 15);
    add_case(grouped_desc(16, 5, 8, 3), "H16 G5 max, both new checks", 15);
    add_case(put_bits(grouped_desc(3, 2, 8, 1), 'h4c, 0, 8, 0), "H3 G2 sum, no queries", 2);
    add_case(put(grouped_desc(12, 8, 8), 'h20, 64, 64'd64), "H12 G8, output too small", 14);
    add_case(put(grouped_desc(16, 16, 8, 2), 'h08, 64, 64'h8), "H16 G16 mean, neighbor base", 10);
    add_case(put(grouped_desc(12, 8, 8), 'h60, 8, 1), "H12 G8, reserved byte", 1);
    add_case(put_bits(grouped_desc(3, 2, 8, 1), 'h50, 0, 9, 0), "H3 G2 sum, chunk length 0", 6);

    // every group size against every query count
    for (int unsigned g = 1; g <= MaxGroupSize; g++) begin
      for (int unsigned q = 1; q <= MaxQueries; q++) begin
        int unsigned heads;
        heads = g * (MaxHeads / g);
        d = grouped_desc(heads, g, q);
        if (ref_fails(d) != 0) fail($sformatf("sweep G%0d Nq%0d fails the reference checks", g, q));
        add_case(d, $sformatf("sweep H%0d G%0d Nq%0d", heads, g, q), 0);
      end
    end

    // read errors bypass the checks and carry no tag
    for (int v = 1; v <= 4; v++) begin
      add_case(break_check(base_desc(), 1 + v, 0), $sformatf("read error %0d", v), 0, 1, 8'(v));
      add_case(base_desc(), $sformatf("read error %0d on a good descriptor", v), 0, 1, 8'(v));
    end

    // random fields against the reference
    for (int r = 0; r < 600; r++) begin
      d = base_desc();
      for (int k = 0; k < 3; k++) d = break_check(d, $urandom_range(1, 16), $urandom_range(0, 11));
      if ($urandom_range(0, 3) == 0) d = keep_valid(d, $urandom_range(0, 13));
      add_case(d, $sformatf("random %0d", r), first_fail(ref_fails(d)));
    end

    while (pending.size() != 0 || sent.size() != 0) @(negedge clk);
    repeat (10) @(negedge clk);

    $display("%0d passed (%0d grouped), %0d rejected, %0d pairs with both checks failing",
             passed_jobs, grouped_jobs, rejected, two_fail_pairs);
    $display("%0d pairs of check 16 with a check that pooled mode skips", pooled_pairs);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
