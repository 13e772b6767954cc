// Job descriptions and number helpers of the top-level testbench.
package gxa_tb_pkg;
  import gxa_pkg::*;
  import gxa_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // NUMBERS
  // ---------------------------------------------------------------------------
  // conversions of the reference model that its SV package does not import
  import "DPI-C" function real gxa_ref_fp32_to_double(input int unsigned bits);
  import "DPI-C" function real gxa_ref_fp8_to_double(
    input int unsigned bits,
    input int e5m2
  );

  function automatic real uniform(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic logic [15:0] to_bf16(real value);
    return 16'(gxa_ref_double_to_bf16(value));
  endfunction

  function automatic logic [31:0] to_fp32(real value);
    return gxa_ref_double_to_fp32(value);
  endfunction

  function automatic real from_bf16(logic [15:0] bits);
    return gxa_ref_bf16_to_double({16'h0, bits});
  endfunction

  // Codes are drawn with a narrow exponent range, so scores stay moderate.
  function automatic logic [7:0] random_element8(kv_fmt_e fmt);
    logic [7:0] code;
    case (fmt)
      KvFp8E4m3: code = {1'($urandom), 4'($urandom_range(9, 4)), 3'($urandom)};
      KvFp8E5m2: code = {1'($urandom), 5'($urandom_range(17, 12)), 2'($urandom)};
      default:   code = 8'($urandom_range(254, 1) - 127);
    endcase
    return code;
  endfunction

  function automatic logic [7:0] nan_element8(kv_fmt_e fmt);
    case (fmt)
      KvFp8E4m3: return 8'h7f;
      KvFp8E5m2: return 8'h7e;
      default:   return 8'h00;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // JOBS
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned base;
    longint unsigned size;
    int              kind;
  } fault_t;

  class gxa_job;
    desc_t d;

    // generation
    int unsigned table_chunks;  // chunks laid out in the table
    int unsigned nbr_index[$];
    logic [31:0] nbr_bias[$];
    real query_amp;
    real key_amp;
    real value_amp;
    real scale;
    int unsigned nan_rows;  // rows given a non-finite element
    int unsigned corrupt;  // descriptor check to break, 0 for none
    longint unsigned share_table;  // table base of another job, 0 for own
    longint unsigned share_queries;  // query base of another job, 0 for own
    int unsigned out_offset;  // beats between the region start and the output
    bit fill;  // 0: lay out addresses only, the caller writes queries and table

    // placement
    bit placed;
    longint unsigned region_lo;
    longint unsigned region_hi;
    longint unsigned desc_addr;
    logic [31:0] desc_image[32];
    fault_t faults[$];
    string notes[$];  // placed non-finite elements

    // progress
    int unsigned seq;
    int unsigned ring_index;
    longint unsigned post_cycle;
    longint unsigned record_cycle;
    bit abort_sent;
    bit abort_hit;
    logic [31:0] abort_cur_seq;  // CUR_SEQ read right after the abort
    int unsigned abort_after;  // cycles after the doorbell, 0 for none
    bit abort_when_full;  // abort once both ports have every ID in use
    bit keep_output;  // keep the output words for a later comparison
    logic [31:0] output_words[$];
    bit keep_image;  // keep the output words whatever the model decides
    logic [31:0] output_image[$];
    logic [511:0] record;
    string name;

    function new(string name = "job");
      this.name = name;
      d = '0;
      d.query_count = 8'd8;
      d.head_count = 8'd1;
      d.head_dim = 8'd64;
      d.nbr_count = 8'd2;
      d.chunk_len = 9'd64;
      d.kv_fmt = KvBf16;
      d.out_fmt = OutFp32;
      d.mode = ModeAttention;
      d.tag = $urandom;
      table_chunks = 0;
      query_amp = 1.0;
      key_amp = 1.0;
      value_amp = 1.0;
      scale = 0.0;
      nan_rows = 0;
      corrupt = 0;
      share_table = 0;
      share_queries = 0;
      out_offset = 0;
      fill = 1'b1;
      abort_after = 0;
    endfunction

    function automatic int unsigned group_size();
      return int'(d.group_size_m1) + 1;
    endfunction

    // Rounded up, so a job whose head count is not a multiple of its group
    // size still gets a table for every query head.
    function automatic int unsigned kv_heads();
      return (int'(d.head_count) + group_size() - 1) / group_size();
    endfunction

    function automatic int unsigned kv_head_of(int unsigned head);
      return head / group_size();
    endfunction

    function automatic int unsigned footprint();
      return int'(row_footprint(d.kv_fmt, d.head_dim));
    endfunction

    function automatic int unsigned rows();
      return d.mode == ModeAttention ? int'(d.query_count) : 1;
    endfunction

    function automatic longint unsigned out_bytes();
      return longint'(d.head_count) * rows() * d.head_dim * (d.out_fmt == OutFp32 ? 4 : 2);
    endfunction

    // multiply-accumulates of both arrays over unmasked tokens and active dimensions
    function automatic longint unsigned macs(longint unsigned tokens_per_head);
      return 2 * longint'(d.query_count) * d.head_dim * tokens_per_head * d.head_count;
    endfunction

    function automatic string shape();
      return $sformatf(
          "%s: q %0d h %0d g %0d d %0d n %0d c %0d kv %0d out %s mode %0d bias %0d nan %0d",
          name,
          d.query_count,
          d.head_count,
          group_size(),
          d.head_dim,
          d.nbr_count,
          d.chunk_len,
          d.kv_fmt,
          d.out_fmt == OutFp32 ? "fp32" : "bf16",
          d.mode,
          d.bias_en,
          d.nan_propagate
      );
    endfunction
  endclass

endpackage
