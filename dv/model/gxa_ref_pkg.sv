package gxa_ref_pkg;
  import gxa_pkg::*;

  // MODEL
  import "DPI-C" function void gxa_ref_reset();
  import "DPI-C" function void gxa_ref_set_reduced(input int reduced);
  import "DPI-C" function void gxa_ref_mem_write32(
    input longint unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int unsigned gxa_ref_mem_read32(input longint unsigned addr);
  import "DPI-C" function void gxa_ref_fault_add(
    input longint unsigned base,
    input longint unsigned size,
    input int kind
  );
  import "DPI-C" function void gxa_ref_fault_clear();
  import "DPI-C" function int gxa_ref_run(
    input longint unsigned desc_addr,
    input int aborted
  );

  // RESULTS
  import "DPI-C" function int gxa_ref_status();
  import "DPI-C" function int gxa_ref_detail();
  import "DPI-C" function int unsigned gxa_ref_masked_neighbors();
  import "DPI-C" function int unsigned gxa_ref_masked_rows();
  import "DPI-C" function int unsigned gxa_ref_no_context_mask();
  import "DPI-C" function int unsigned gxa_ref_tag();
  import "DPI-C" function int gxa_ref_unsure();
  import "DPI-C" function longint unsigned gxa_ref_out_base();
  import "DPI-C" function int unsigned gxa_ref_out_bytes();
  import "DPI-C" function int unsigned gxa_ref_out_word(input int unsigned index);
  import "DPI-C" function real gxa_ref_out_value(input int unsigned element);
  import "DPI-C" function int unsigned gxa_ref_elements();

  // CHECKS
  import "DPI-C" function void gxa_ref_dut_write32(
    input int unsigned index,
    input int unsigned data
  );
  import "DPI-C" function int gxa_ref_check(input int verbose);
  import "DPI-C" function int unsigned gxa_ref_stat_elements();
  import "DPI-C" function int unsigned gxa_ref_stat_ulp_misses();
  import "DPI-C" function real gxa_ref_stat_worst_error();

  // CONVERSIONS
  import "DPI-C" function int unsigned gxa_ref_double_to_bf16(input real value);
  import "DPI-C" function int unsigned gxa_ref_double_to_fp32(input real value);
  import "DPI-C" function real gxa_ref_bf16_to_double(input int unsigned bits);

  localparam int UnsureDetail = 1;
  localparam int UnsureTimeout = 2;
  localparam int UnsureCounts = 4;
  localparam int UnsureOutput = 8;

  // DESCRIPTOR IMAGE
  function automatic logic [31:0] shape_word(desc_t d);
    return {d.nbr_count, d.head_dim, d.head_count, d.query_count};
  endfunction

  function automatic logic [31:0] format_word(desc_t d);
    logic [31:0] w = '0;
    w[8:0] = d.chunk_len;
    w[15:12] = d.group_size_m1;
    w[18:16] = d.kv_fmt;
    w[20] = d.out_fmt;
    w[25:24] = d.mode;
    w[28] = d.bias_en;
    w[29] = d.nan_propagate;
    return w;
  endfunction

  // Words of the 128-byte descriptor, little endian. The reserved bytes are
  // zero. A test that wants them set changes the words itself.
  function automatic void desc_words(desc_t d, output logic [31:0] words[32]);
    foreach (words[i]) words[i] = '0;
    {words[DescOffQueryBase/4+1], words[DescOffQueryBase/4]} = d.query_base;
    {words[DescOffNbrBase/4+1], words[DescOffNbrBase/4]} = d.nbr_base;
    {words[DescOffTableBase/4+1], words[DescOffTableBase/4]} = d.table_base;
    {words[DescOffOutBase/4+1], words[DescOffOutBase/4]} = d.out_base;
    {words[DescOffOutSize/4+1], words[DescOffOutSize/4]} = d.out_size;
    words[DescOffChunkStride/4] = d.chunk_stride;
    words[DescOffHeadStride/4] = d.head_stride;
    words[DescOffRowStride/4] = d.row_stride;
    words[DescOffValueOffset/4] = d.value_offset;
    words[DescOffKscaleOffset/4] = d.kscale_offset;
    words[DescOffVscaleOffset/4] = d.vscale_offset;
    words[DescOffScoreScale/4] = d.score_scale;
    words[DescOffTableBound/4] = d.table_bound;
    words[DescOffTag/4] = d.tag;
    words[DescOffShape/4] = shape_word(d);
    words[DescOffFormat/4] = format_word(d);
  endfunction

  function automatic void ref_write_words(longint unsigned addr, logic [31:0] words[32]);
    foreach (words[i]) gxa_ref_mem_write32(addr + 4 * longint'(i), words[i]);
  endfunction

  function automatic void ref_write_desc(longint unsigned addr, desc_t d);
    logic [31:0] words[32];
    desc_words(d, words);
    ref_write_words(addr, words);
  endfunction

  function automatic void ref_write16(longint unsigned addr, logic [15:0] value);
    longint unsigned word_addr = addr & ~64'h3;
    logic [31:0] word = gxa_ref_mem_read32(word_addr);
    if (addr[1]) word[31:16] = value;
    else word[15:0] = value;
    gxa_ref_mem_write32(word_addr, word);
  endfunction

  function automatic void ref_write_bf16(longint unsigned addr, real value);
    ref_write16(addr, 16'(gxa_ref_double_to_bf16(value)));
  endfunction

endpackage
