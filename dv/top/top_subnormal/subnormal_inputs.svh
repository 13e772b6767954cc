// SUBNORMAL CODES
function automatic logic [15:0] bf16_subnormal(bit negative);
  return {negative, 8'h00, 7'($urandom_range(127, 1))};
endfunction

function automatic logic [7:0] fp8_subnormal(kv_fmt_e fmt, bit negative);
  if (fmt == KvFp8E5m2) return {negative, 5'h00, 2'($urandom_range(3, 1))};
  return {negative, 4'h0, 3'($urandom_range(7, 1))};
endfunction

// FP32 subnormal of at most the given mantissa
function automatic logic [31:0] fp32_subnormal(int unsigned mantissa_max);
  return {1'($urandom), 8'h00, 23'($urandom_range(mantissa_max, 1))};
endfunction

function automatic void element_bytes(gxa_job job, bit negative_only, output logic [7:0] bytes[2]);
  bit negative = negative_only || $urandom_range(1);
  if (job.d.kv_fmt == KvBf16) begin
    logic [15:0] code = bf16_subnormal(negative);
    bytes = '{code[7:0], code[15:8]};
  end else begin
    bytes = '{fp8_subnormal(job.d.kv_fmt, negative), 8'h00};
  end
endfunction

// ROWS
// A key or value row of subnormal elements only.
function automatic void subnormal_row(gxa_job job, int unsigned chunk, int unsigned head,
                                      int unsigned row, bit value, bit negative_only = 1'b0);
  logic [7:0] bytes[$];
  for (int j = 0; j < job.d.head_dim; j++) begin
    logic [7:0] code[2];
    element_bytes(job, negative_only, code);
    bytes.push_back(code[0]);
    if (job.d.kv_fmt == KvBf16) bytes.push_back(code[1]);
  end
  put_bytes(row_addr(job, chunk, head, row, value), bytes, 8'hff);
endfunction

// Replaces some elements of a row with subnormal codes, and one with -0.
function automatic void sprinkle(gxa_job job, int unsigned chunk, int unsigned head,
                                 int unsigned row, bit value, int unsigned count);
  int unsigned width = job.d.kv_fmt == KvBf16 ? 2 : 1;
  for (int i = 0; i <= count; i++) begin
    longint unsigned addr = row_addr(job, chunk, head, row, value) +
        width * $urandom_range(job.d.head_dim - 1);
    logic [31:0] word = get_word(addr & ~64'h3);
    logic [7:0] code[2];
    element_bytes(job, 1'b0, code);
    if (i == count) code = width == 2 ? '{8'h00, 8'h80} : '{8'h80, 8'h00};
    word[addr[1:0]*8+:8] = code[0];
    if (width == 2) word[addr[1:0]*8+8+:8] = code[1];
    put_word(addr & ~64'h3, word);
  end
endfunction

// A query of BF16 codes.
function automatic void put_query(gxa_job job, int unsigned head, int unsigned query,
                                  logic [15:0] codes[$]);
  logic [7:0] bytes[$];
  foreach (codes[j]) begin
    bytes.push_back(codes[j][7:0]);
    bytes.push_back(codes[j][15:8]);
  end
  put_bytes(job.d.query_base + (longint'(head) * job.d.query_count + query) * 2 *
                job.d.head_dim, bytes, 8'h00);
endfunction

function automatic void put_scale(gxa_job job, int unsigned chunk, int unsigned head,
                                  int unsigned row, bit value, logic [31:0] bits);
  put_word(row_addr(job, chunk, head, 0, 1'b0) +
               (value ? job.d.vscale_offset : job.d.kscale_offset) + 4 * row, bits);
endfunction

function automatic gxa_job subnormal_job(string name, int unsigned queries, int unsigned heads,
                                         int unsigned dim, int unsigned neighbors,
                                         int unsigned chunk_len, kv_fmt_e kv_fmt = KvBf16,
                                         mode_e mode = ModeAttention);
  gxa_job job = make_job(name, queries, heads, dim, neighbors, chunk_len, kv_fmt, OutFp32,
                         mode);
  job.table_chunks = neighbors;
  for (int n = 0; n < neighbors; n++) job.nbr_index.push_back(n);
  return job;
endfunction
