// ---------------------------------------------------------------------------
// CLOCK, RESET AND CYCLE COUNT
// ---------------------------------------------------------------------------
logic clk = 1'b0;
logic rst_n = 1'b0;
always #1 clk = ~clk;

longint unsigned cycle = 0;
always @(posedge clk) cycle <= cycle + 1;

// ---------------------------------------------------------------------------
// DUT AND MEMORY
// ---------------------------------------------------------------------------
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
// ADDRESS MAP
// ---------------------------------------------------------------------------
localparam longint unsigned JobRingBase = 64'h0000_0001_0000_0000;
localparam longint unsigned CplRingBase = 64'h0000_0001_0100_0000;
localparam longint unsigned DataBase = 64'h0000_0002_0000_0000;
localparam longint unsigned RegionSpan = 64'h0000_0000_0400_0000;
localparam int unsigned Regions = 8;
localparam logic [31:0] OutFill = 32'h7fa0_7fa0;  // NaN in both output formats

// ---------------------------------------------------------------------------
// CHECK BOOKKEEPING
// ---------------------------------------------------------------------------
int unsigned errors = 0;
int unsigned checks = 0;
string test_name = "top";

function automatic void fail(string what);
  errors++;
  if (errors <= 50) $display("ERROR cycle %0d: %s", cycle, what);
endfunction

function automatic void expect_eq(string what, longint unsigned seen, longint unsigned expected);
  checks++;
  if (seen != expected) fail($sformatf("%s: expected %0h, seen %0h", what, expected, seen));
endfunction

// WATCHDOG
// The limit counts cycles without a completion record or an explicit kick.
// The process itself is at the end of this file.
longint unsigned watchdog_limit = 100_000;
longint unsigned last_progress = 0;

function automatic void kick();
  last_progress = cycle;
endfunction


// ---------------------------------------------------------------------------
// RESET BEHAVIOUR
// ---------------------------------------------------------------------------
// Checked from the first clock edge that has already seen rst_n low, because
// the reset is synchronous.
logic rst_seen_low = 1'b0;
always @(posedge clk) rst_seen_low <= !rst_n;

always @(posedge clk) begin
  if (!rst_n && rst_seen_low) begin
    if (s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready || s_axil_rvalid)
      fail("AXI4-Lite ready or valid high in reset");
    if (m0_axi_arvalid || m0_axi_rready || m1_axi_arvalid || m1_axi_rready)
      fail("read master valid or ready high in reset");
    if (m_axi_awvalid || m_axi_wvalid || m_axi_bready)
      fail("write master valid or ready high in reset");
  end
end

// ---------------------------------------------------------------------------
// AXI4-LITE DRIVER
// ---------------------------------------------------------------------------
int unsigned cpl_head_sw = 0;  // completion head as last accepted by the engine
int unsigned lite_w_delay_max = 0;  // cycles W may trail AW, or AW trail W

task automatic axil_write(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp,
                          input logic [3:0] strb = 4'hf);
  bit aw_done = 1'b0;
  bit w_done = 1'b0;
  int unsigned lag = lite_w_delay_max != 0 ? $urandom_range(lite_w_delay_max) : 0;
  bit w_first = $urandom_range(1);

  s_axil_awaddr <= addr;
  s_axil_wdata  <= data;
  s_axil_wstrb  <= strb;
  s_axil_bready <= 1'b1;
  if (lag == 0 || w_first) s_axil_wvalid <= 1'b1;
  if (lag == 0 || !w_first) s_axil_awvalid <= 1'b1;
  while (!(aw_done && w_done)) begin
    @(posedge clk);
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done = 1'b1;
      s_axil_awvalid <= 1'b0;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_done = 1'b1;
      s_axil_wvalid <= 1'b0;
    end
    if (lag != 0) begin
      lag--;
      if (lag == 0) begin
        if (w_first && !aw_done) s_axil_awvalid <= 1'b1;
        if (!w_first && !w_done) s_axil_wvalid <= 1'b1;
      end
    end
  end
  if (addr == RegCplHead) cpl_head_sw = data;
  do @(posedge clk); while (!s_axil_bvalid);
  resp = s_axil_bresp;
  s_axil_bready <= 1'b0;
endtask

task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                         output logic [1:0] resp);
  s_axil_araddr  <= addr;
  s_axil_arvalid <= 1'b1;
  s_axil_rready  <= 1'b1;
  do @(posedge clk); while (!s_axil_arready);
  s_axil_arvalid <= 1'b0;
  while (!s_axil_rvalid) @(posedge clk);
  data = s_axil_rdata;
  resp = s_axil_rresp;
  s_axil_rready <= 1'b0;
endtask

task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [1:0] expect_resp = RespOkay);
  logic [1:0] resp;
  axil_write(addr, data, resp);
  expect_eq($sformatf("BRESP of write %h to register %03h", data, addr), resp, expect_resp);
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  axil_read(addr, data, resp);
  expect_eq($sformatf("RRESP of register %03h", addr), resp, RespOkay);
endtask

task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask = '1);
  logic [31:0] data;
  reg_read(addr, data);
  expect_eq($sformatf("register %03h", addr), data & mask, expected & mask);
endtask

// ---------------------------------------------------------------------------
// BUS MONITORS
// ---------------------------------------------------------------------------
int outstanding[2] = '{0, 0};  // read bursts issued and not finished, a port
int id_open[2][64];  // the same by ID, so a stray beat is not taken for a burst's end

always @(posedge clk) begin
  if (!rst_n) begin
    outstanding[0] <= 0;
    outstanding[1] <= 0;
    foreach (id_open[p, id]) id_open[p][id] = 0;
  end else begin
    int change[2];
    change = '{0, 0};
    if (m0_axi_arvalid && m0_axi_arready) begin
      id_open[0][m0_axi_arid]++;
      change[0]++;
    end
    if (m1_axi_arvalid && m1_axi_arready) begin
      id_open[1][m1_axi_arid]++;
      change[1]++;
    end
    if (m0_axi_rvalid && m0_axi_rready && m0_axi_rlast && id_open[0][m0_axi_rid] > 0) begin
      id_open[0][m0_axi_rid]--;
      change[0]--;
    end
    if (m1_axi_rvalid && m1_axi_rready && m1_axi_rlast && id_open[1][m1_axi_rid] > 0) begin
      id_open[1][m1_axi_rid]--;
      change[1]--;
    end
    outstanding[0] <= outstanding[0] + change[0];
    outstanding[1] <= outstanding[1] + change[1];
  end
end

// RING STATE
int unsigned job_log2 = 4;
int unsigned cpl_log2 = 3;
int unsigned posted = 0;  // descriptors posted since the rings were enabled
int unsigned checked = 0;  // records checked since the rings were enabled
int unsigned record_writes = 0;  // record writes seen on the bus since enabling

function automatic int unsigned job_size();
  return 1 << job_log2;
endfunction

function automatic int unsigned cpl_size();
  return 1 << cpl_log2;
endfunction

// Every record write must go to the next slot and find room in the ring.
always @(posedge clk) begin
  if (rst_n && m_axi_awvalid && m_axi_awready && m_axi_awaddr >= CplRingBase &&
      m_axi_awaddr < CplRingBase + 64 * cpl_size()) begin
    int unsigned index;
    index = int'((m_axi_awaddr - CplRingBase) >> 6);
    expect_eq("completion ring slot written", index, record_writes % cpl_size());
    expect_eq("record burst length", m_axi_awlen, 0);
    if (((index + 1) % cpl_size()) == cpl_head_sw % cpl_size())
      fail($sformatf(
           "record written to slot %0d while the ring is full (CPL_HEAD %0d)", index, cpl_head_sw));
    record_writes++;
  end
end

// B responses return in AW order, so a queue of AW kinds tells which B
// acknowledges a record.
bit aw_is_record[$];
int unsigned records_acked = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    aw_is_record.delete();
  end else begin
    if (m_axi_awvalid && m_axi_awready)
      aw_is_record.push_back(
          m_axi_awaddr >= CplRingBase && m_axi_awaddr < CplRingBase + 64 * cpl_size());
    if (m_axi_bvalid && m_axi_bready) begin
      if (aw_is_record.size() == 0) fail("B response with no write outstanding");
      else if (aw_is_record.pop_front()) records_acked++;
    end
  end
end

// RECORD WATCHER
// Software polls the phase bit. This process does the same every cycle and
// keeps the record and the cycle it appeared.
typedef struct {
  logic [511:0]    beat;
  longint unsigned cycle;
} record_t;

record_t records[$];
bit watch_enable = 1'b0;
int unsigned watch_index = 0;
bit watch_phase = 1'b1;

always @(posedge clk) begin
  if (watch_enable) begin
    logic [511:0] beat;
    beat = u_mem.read_beat(CplRingBase + 64 * longint'(watch_index));
    if (beat[16] == watch_phase) begin
      record_t r;
      r.beat  = beat;
      r.cycle = cycle;
      records.push_back(r);
      watch_index++;
      if (watch_index == cpl_size()) begin
        watch_index = 0;
        watch_phase = !watch_phase;
      end
      kick();
    end
  end
end

// ---------------------------------------------------------------------------
// MEMORY IMAGE
// ---------------------------------------------------------------------------
function automatic void put_beat(longint unsigned addr, logic [511:0] data);
  u_mem.write_beat(addr, data);
  for (int w = 0; w < 16; w++) gxa_ref_mem_write32(addr + 4 * longint'(w), data[w*32+:32]);
endfunction

function automatic void put_word(longint unsigned addr, logic [31:0] data);
  u_mem.write_word(addr, data);
  gxa_ref_mem_write32(addr, data);
endfunction

function automatic logic [31:0] get_word(longint unsigned addr);
  return u_mem.read_word(addr);
endfunction

// Bytes from a 64-byte aligned address, the last beat padded with pad.
function automatic void put_bytes(longint unsigned addr, logic [7:0] bytes[$], logic [7:0] pad);
  logic [511:0] beat;
  int unsigned beats = (bytes.size() + 63) / 64;
  for (int b = 0; b < beats; b++) begin
    for (int i = 0; i < 64; i++) begin
      int unsigned k = b * 64 + i;
      beat[i*8+:8] = k < bytes.size() ? bytes[k] : pad;
    end
    put_beat(addr + 64 * longint'(b), beat);
  end
endfunction

function automatic longint unsigned round_up(longint unsigned value, longint unsigned unit);
  return ((value + unit - 1) / unit) * unit;
endfunction

// ---------------------------------------------------------------------------
// JOB LAYOUT
// ---------------------------------------------------------------------------
int unsigned laid_out = 0;
gxa_job region_owner[Regions];  // last job placed in each region
real table_max_abs[longint unsigned];  // largest |V| of each table, by table base

function automatic void key_value_row(gxa_job job, real amp, output logic [7:0] bytes[$]);
  bytes.delete();
  for (int j = 0; j < job.d.head_dim; j++) begin
    if (job.d.kv_fmt == KvBf16) begin
      logic [15:0] bits = to_bf16(uniform(-amp, amp));
      bytes.push_back(bits[7:0]);
      bytes.push_back(bits[15:8]);
    end else begin
      bytes.push_back(random_element8(job.d.kv_fmt));
    end
  end
endfunction

function automatic real row_max_abs(gxa_job job, logic [7:0] bytes[$], real vscale);
  real m = 0.0;
  for (int j = 0; j < job.d.head_dim; j++) begin
    real x;
    case (job.d.kv_fmt)
      KvBf16: x = from_bf16({bytes[2*j+1], bytes[2*j]});
      KvFp8E4m3: x = gxa_ref_fp8_to_double(bytes[j], 0);
      KvFp8E5m2: x = gxa_ref_fp8_to_double(bytes[j], 1);
      default: x = real'($signed(bytes[j])) * vscale;
    endcase
    if (x < 0) x = -x;
    if (x > m) m = x;
  end
  return m;
endfunction

// The head is a key/value head of the table, the same as the query head when
// the group size is 1.
function automatic longint unsigned row_addr(gxa_job job, int unsigned chunk, int unsigned head,
                                             int unsigned row, bit value);
  return job.d.table_base + longint'(chunk) * job.d.chunk_stride +
      longint'(head) * job.d.head_stride + longint'(row) * job.d.row_stride +
      (value ? longint'(job.d.value_offset) : 0);
endfunction

function automatic string table_head_name(gxa_job job);
  return job.group_size() > 1 ? "kv head" : "head";
endfunction

// Places queries, neighbor list, table and output of a job in the next
// region, writes them to the memory model and the reference model, and
// builds the descriptor image.
function automatic void layout_job(gxa_job job);
  longint unsigned p;
  int unsigned fp = job.footprint();
  logic [7:0] bytes[$];
  int unsigned heads = job.d.head_count;
  int unsigned kv_heads = job.kv_heads();
  real max_abs = 0.0;

  if (region_owner[laid_out%Regions] != null && region_owner[laid_out%Regions].record_cycle == 0)
    fail($sformatf(
         "%s laid out over the data of %s, which has no record yet",
         job.name,
         region_owner[laid_out%Regions].name
         ));
  region_owner[laid_out%Regions] = job;
  job.placed = 1'b1;
  job.region_lo = DataBase + longint'(laid_out % Regions) * RegionSpan;
  laid_out++;
  p = job.region_lo;

  // queries
  job.d.query_base = job.share_queries != 0 ? job.share_queries : p;
  if (job.d.mode == ModeAttention && job.share_queries == 0 && job.fill) begin
    for (int h = 0; h < heads; h++) begin
      for (int q = 0; q < job.d.query_count; q++) begin
        bytes.delete();
        for (int j = 0; j < job.d.head_dim; j++) begin
          logic [15:0] bits = to_bf16(uniform(-job.query_amp, job.query_amp));
          bytes.push_back(bits[7:0]);
          bytes.push_back(bits[15:8]);
        end
        put_bytes(p, bytes, 8'h00);
        p += 2 * longint'(job.d.head_dim);
      end
    end
  end
  if (job.d.mode == ModeAttention && job.share_queries == 0 && !job.fill)
    p += 2 * longint'(heads) * job.d.query_count * job.d.head_dim;
  p = round_up(p + 64, 4096);

  // neighbor list, with garbage past the last entry
  if (job.table_chunks == 0) job.table_chunks = job.d.nbr_count + 2;
  job.d.nbr_base = p;
  bytes.delete();
  for (int n = 0; n < round_up(job.d.nbr_count, 8); n++) begin
    logic [31:0] index;
    logic [31:0] bias;
    if (n < job.d.nbr_count) begin
      if (n >= job.nbr_index.size()) job.nbr_index.push_back($urandom_range(job.table_chunks - 1));
      if (n >= job.nbr_bias.size())
        job.nbr_bias.push_back(job.d.bias_en ? to_fp32(uniform(-2.0, 2.0)
                               ) : 32'h7fc0_0000 | $urandom);
      index = job.nbr_index[n];
      bias  = job.nbr_bias[n];
    end else begin
      index = 32'hffff_ffff;
      bias  = 32'h7f80_0000;
    end
    for (int i = 0; i < 4; i++) bytes.push_back(index[i*8+:8]);
    for (int i = 0; i < 4; i++) bytes.push_back(bias[i*8+:8]);
  end
  put_bytes(p, bytes, 8'hff);
  p = round_up(p + bytes.size() + 64, 4096);

  // table: keys, values and INT8 scale vectors; a shared table keeps the
  // strides and offsets the test gave
  if (job.share_table != 0) begin
    job.d.table_base  = job.share_table;
    job.d.table_bound = job.table_chunks;
  end else begin
    job.d.table_base = p;
    job.d.row_stride = fp;
    job.d.head_stride = job.d.chunk_len * fp;
    job.d.chunk_stride = kv_heads * job.d.chunk_len * fp;
    job.d.value_offset = 32'(round_up(longint'(job.table_chunks) * job.d.chunk_stride, 4096));
    job.d.kscale_offset = 2 * job.d.value_offset;
    job.d.vscale_offset = 3 * job.d.value_offset;
    job.d.table_bound = job.table_chunks;
    for (int n = 0; n < job.table_chunks && job.fill; n++) begin
      for (int h = 0; h < kv_heads; h++) begin
        logic [7:0] scale_bytes[2][$];
        real vscale[$];
        if (job.d.kv_fmt == KvInt8) begin
          for (int s = 0; s < 2; s++) begin
            for (int r = 0; r < job.d.chunk_len; r++) begin
              real value = uniform(0.004, 0.02);
              logic [31:0] bits = to_fp32(value);
              if (s == 1) vscale.push_back(gxa_ref_fp32_to_double(bits));
              for (int i = 0; i < 4; i++) scale_bytes[s].push_back(bits[i*8+:8]);
            end
            put_bytes(row_addr(job, n, h, 0, 0
                      ) + (s == 0 ? job.d.kscale_offset : job.d.vscale_offset), scale_bytes[s],
                      8'h00);
          end
        end
        for (int r = 0; r < job.d.chunk_len; r++) begin
          key_value_row(job, job.key_amp, bytes);
          put_bytes(row_addr(job, n, h, r, 0), bytes, 8'hff);
          key_value_row(job, job.value_amp, bytes);
          put_bytes(row_addr(job, n, h, r, 1), bytes, 8'hff);
          begin
            real m = row_max_abs(job, bytes, job.d.kv_fmt == KvInt8 ? vscale[r] : 1.0);
            if (m > max_abs) max_abs = m;
          end
        end
      end
    end
    table_max_abs[job.d.table_base] = max_abs;
    p = job.d.table_base + 4 * longint'(job.d.value_offset);
  end

  // non-finite rows
  for (int i = 0; i < job.nan_rows; i++) begin
    int unsigned n = job.nbr_index[$urandom_range(job.d.nbr_count-1)];
    int unsigned h = $urandom_range(kv_heads - 1);
    int unsigned r = $urandom_range(job.d.chunk_len - 1);
    int unsigned j = $urandom_range(job.d.head_dim - 1);
    bit value = $urandom_range(1);
    longint unsigned addr = row_addr(job, n, h, r, value);
    if (job.d.kv_fmt == KvInt8)
      job.notes.push_back(
          $sformatf("zero %s scale: chunk %0d %s %0d row %0d", value ? "value" : "key", n,
                    table_head_name(job), h, r));
    else
      job.notes.push_back($sformatf(
                          "non-finite %s element: chunk %0d %s %0d row %0d dim %0d",
                          value ? "value" : "key",
                          n,
                          table_head_name(job),
                          h,
                          r,
                          j
                          ));
    if (job.d.kv_fmt == KvBf16) begin
      longint unsigned e = addr + 2 * j;
      logic [31:0] word = get_word(e & ~64'h3);
      logic [15:0] code = $urandom_range(1) ? 16'h7f80 : 16'hffc1;
      if (e[1]) word[31:16] = code;
      else word[15:0] = code;
      put_word(e & ~64'h3, word);
    end else if (job.d.kv_fmt == KvInt8) begin
      // INT8 has no non-finite code, so a zero scale stands in for it
      put_word(row_addr(job, n, h, 0, 0
               ) + (value ? job.d.vscale_offset : job.d.kscale_offset) + 4 * r, 32'h0);
    end else begin
      longint unsigned e = addr + j;
      logic [31:0] word = get_word(e & ~64'h3);
      word[e[1:0]*8+:8] = nan_element8(job.d.kv_fmt);
      put_word(e & ~64'h3, word);
    end
  end

  // output, prefilled with NaN, with a guard beat on either side
  p = round_up(p, 4096) + 64 * longint'(job.out_offset + 1);
  job.d.out_base = p;
  job.d.out_size = round_up(job.out_bytes(), 64);
  for (longint unsigned a = p - 64; a < p + job.d.out_size + 64; a += 64)
  put_beat(a, {16{OutFill}});
  job.region_hi = p + job.d.out_size + 64;

  if (job.scale == 0.0) job.scale = 1.0 / $sqrt(real'(job.d.head_dim));
  job.d.score_scale = to_fp32(job.scale);

  corrupt_desc(job);
endfunction

// Breaks the descriptor for one check, keeping every earlier check passing.
function automatic void corrupt_desc(gxa_job job);
  int unsigned fp = job.footprint();
  bit reserved_byte = 1'b0;
  case (job.corrupt)
    0: ;
    DetailReserved: reserved_byte = 1'b1;
    DetailQueryCount:
    job.d.query_count = $urandom_range(1) ? 8'd0 : 8'($urandom_range(255, MaxQueries + 1));
    DetailHeadCount:
    job.d.head_count = $urandom_range(1) ? 8'd0 : 8'($urandom_range(255, MaxHeads + 1));
    DetailHeadDim: begin
      int unsigned bad[6] = '{0, 16, 33, 48, 160, 255};
      job.d.head_dim = 8'(bad[$urandom_range(5)]);
    end
    DetailNbrCount:
    job.d.nbr_count = $urandom_range(1) ? 8'd0 : 8'($urandom_range(255, MaxNeighbors + 1));
    DetailChunkLen:
    job.d.chunk_len = $urandom_range(1) ? 9'd0 : 9'($urandom_range(511, MaxChunkLen + 1));
    DetailKvFormat: job.d.kv_fmt = kv_fmt_e'($urandom_range(7, 4));
    DetailScoreScale: begin
      logic [31:0] bad[4] = '{32'h0000_0000, 32'h8000_0000, 32'h7f80_0000, 32'hffc0_0000};
      job.d.mode = ModeAttention;
      job.d.score_scale = bad[$urandom_range(3)];
    end
    DetailQueryAlign: begin
      job.d.mode = ModeAttention;
      job.d.query_base += 64'(2 * $urandom_range(31, 1));
    end
    DetailNbrAlign: job.d.nbr_base += 64'(8 * $urandom_range(7, 1));
    DetailTableAlign:
    case ($urandom_range(
        5
    ))
      0: job.d.table_base += 64'(fp / 2);
      1: job.d.chunk_stride += fp / 2;
      2: job.d.head_stride += fp / 2;
      3: job.d.row_stride += fp / 2;
      4: job.d.value_offset += fp / 2;
      default: job.d.row_stride = 0;
    endcase
    DetailScaleAlign: begin
      job.d.kv_fmt = KvInt8;
      if ($urandom_range(1)) job.d.kscale_offset += 4;
      else job.d.vscale_offset += 32;
    end
    DetailOutAlign: job.d.out_base += 64'(16 * $urandom_range(3, 1));
    DetailOutSize: job.d.out_size = job.out_bytes() - 64'(2 * $urandom_range(8, 1));
    DetailGroupSize: begin
      int unsigned sizes[$];
      for (int g = 2; g <= MaxGroupSize; g++) if (job.d.head_count % g != 0) sizes.push_back(g);
      job.d.group_size_m1 = 4'(sizes[$urandom_range(sizes.size() - 1)] - 1);
    end
    DetailGroupPooled: begin
      int unsigned sizes[$];
      if (job.group_size() > 1) sizes.push_back(job.group_size());
      else for (int g = 2; g <= MaxGroupSize; g++) if (job.d.head_count % g == 0) sizes.push_back(g);
      if (sizes.size() == 0) begin
        fail($sformatf("%s: %0d heads have no group size above 1", job.name, job.d.head_count));
      end else begin
        job.d.group_size_m1 = 4'(sizes[$urandom_range(sizes.size() - 1)] - 1);
        job.d.mode = mode_e'($urandom_range(3, 1));
      end
    end
    default: fail($sformatf("%s: no way to break check %0d", job.name, job.corrupt));
  endcase
  desc_words(job.d, job.desc_image);
  if (reserved_byte) begin
    if ($urandom_range(1)) begin
      int unsigned byte_index = $urandom_range(8'h7f, 8'h54);
      job.desc_image[byte_index/4][(byte_index%4)*8+:8] = 8'($urandom_range(255, 1));
    end else begin
      int unsigned unused[$];
      for (int b = 0; b < 32; b++) if (!DescFormatUsedBits[b] && b != 20) unused.push_back(b);
      job.desc_image[DescOffFormat/4][unused[$urandom_range(unused.size()-1)]] = 1'b1;
    end
  end
endfunction

// Overwrites one key or value row with given values (BF16 tables only).
function automatic void write_row(gxa_job job, int unsigned chunk, int unsigned head,
                                  int unsigned row, bit value, real values[$]);
  logic [7:0] bytes[$];
  foreach (values[j]) begin
    logic [15:0] bits = to_bf16(values[j]);
    bytes.push_back(bits[7:0]);
    bytes.push_back(bits[15:8]);
  end
  put_bytes(row_addr(job, chunk, head, row, value), bytes, 8'hff);
endfunction

function automatic void read_query(gxa_job job, int unsigned head, int unsigned query,
                                   output real values[$]);
  longint unsigned base = job.d.query_base +
      (longint'(head) * job.d.query_count + query) * 2 * job.d.head_dim;
  values.delete();
  for (int j = 0; j < job.d.head_dim; j++) begin
    logic [31:0] word = get_word((base + 2 * j) & ~64'h3);
    values.push_back(from_bf16(j % 2 ? word[31:16] : word[15:0]));
  end
endfunction

function automatic void add_fault(gxa_job job, longint unsigned base, longint unsigned size,
                                  int kind);
  fault_t f;
  f.base = base;
  f.size = size;
  f.kind = kind;
  job.faults.push_back(f);
endfunction

// ---------------------------------------------------------------------------
// RINGS
// ---------------------------------------------------------------------------
gxa_job inflight[$];
int unsigned status_count[int];  // records seen, by status code
int unsigned lifetime_records = 0;  // records since the last reset
int unsigned lifetime_errors = 0;  // of them, status other than OK
bit irq_completion_seen = 1'b0;  // since IRQ_STATUS was last cleared
bit irq_error_seen = 1'b0;
longint unsigned last_irq_clear = 0;
longint unsigned first_doorbell = 0;
longint unsigned last_record = 0;
bit use_irq = 1'b1;
int unsigned max_inflight = 4;
int unsigned cpl_return_delay_max = 0;

task automatic enable_rings(int unsigned job_ring_log2, int unsigned cpl_ring_log2);
  logic [31:0] ctrl;
  reg_read(RegCtrl, ctrl);
  if (ctrl[0]) reg_write(RegCtrl, 32'h0);
  job_log2 = job_ring_log2;
  cpl_log2 = cpl_ring_log2;
  for (int i = 0; i < cpl_size(); i++) put_beat(CplRingBase + 64 * longint'(i), '0);
  reg_write(RegJobBaseLo, JobRingBase[31:0]);
  reg_write(RegJobBaseHi, JobRingBase[63:32]);
  reg_write(RegJobSize, job_log2);
  reg_write(RegCplBaseLo, CplRingBase[31:0]);
  reg_write(RegCplBaseHi, CplRingBase[63:32]);
  reg_write(RegCplSize, cpl_log2);
  reg_write(RegIrqEnable, use_irq ? 32'h3 : 32'h0);
  reg_write(RegCtrl, 32'h1);
  reg_write(RegJobTail, 32'h0);
  reg_write(RegCplHead, 32'h0);
  posted = 0;
  checked = 0;
  record_writes = 0;
  records_acked = 0;
  records.delete();
  inflight.delete();
  watch_index  = 0;
  watch_phase  = 1'b1;
  watch_enable = 1'b1;
  u_mem.clear_windows();
  u_mem.add_window(CplRingBase, 64 * cpl_size());
endtask

function automatic void refresh_windows_and_faults();
  u_mem.clear_windows();
  u_mem.add_window(CplRingBase, 64 * cpl_size());
  u_mem.clear_faults();
  gxa_ref_fault_clear();
  foreach (inflight[i]) begin
    u_mem.add_window(inflight[i].d.out_base, inflight[i].d.out_size);
    foreach (inflight[i].faults[f]) begin
      u_mem.add_fault(inflight[i].faults[f].base, inflight[i].faults[f].size,
                      inflight[i].faults[f].kind);
      gxa_ref_fault_add(inflight[i].faults[f].base, inflight[i].faults[f].size,
                        inflight[i].faults[f].kind);
    end
  end
endfunction

// Writes the descriptor into its ring slot. The doorbell is rung separately.
function automatic void post_job(gxa_job job);
  job.ring_index = posted % job_size();
  job.seq = posted;
  job.desc_addr = JobRingBase + 128 * longint'(job.ring_index);
  for (int i = 0; i < 32; i++) put_word(job.desc_addr + 4 * longint'(i), job.desc_image[i]);
  job.post_cycle = cycle;
  posted++;
  inflight.push_back(job);
  refresh_windows_and_faults();
endfunction

task automatic ring_doorbell();
  if (first_doorbell == 0) first_doorbell = cycle;
  reg_write(RegJobTail, posted % job_size());
endtask

task automatic send_abort(gxa_job job);
  logic [31:0] status;
  reg_write(RegAbort, job.seq);
  reg_read(RegStatus, status);
  job.abort_sent = 1'b1;
  job.abort_hit  = status[StatusBitAbortHit];
  reg_read(RegCurSeq, job.abort_cur_seq);
  $display("cycle %0d: abort of job %0d (%s), %s", cycle, job.seq, job.name,
           job.abort_hit ? "hit" : "missed");
endtask

// ---------------------------------------------------------------------------
// FAILURE REPORT
// ---------------------------------------------------------------------------
bit verbose_records = 1'b0;  // print every record, not only failing ones

function automatic string fault_name(int kind);
  case (kind)
    FaultSlverr: return "SLVERR";
    FaultDecerr: return "DECERR";
    FaultPoison: return "poison";
    FaultUnanswered: return "unanswered";
    FaultWriteSlverr: return "write SLVERR";
    FaultWriteDecerr: return "write DECERR";
    default: return $sformatf("fault %0d", kind);
  endcase
endfunction

// Names a faulted beat by what the job keeps there, so a failing job of a
// random run can be rebuilt as a directed one.
function automatic string beat_place(gxa_job job, longint unsigned addr);
  longint unsigned offset;
  longint unsigned section;
  longint unsigned rest;
  string part[4] = '{"key row", "value row", "key scales", "value scales"};
  if (addr >= job.d.query_base && job.d.mode == ModeAttention &&
      addr < job.d.query_base + 2 * longint'(job.d.head_count) * job.d.query_count * job.d.head_dim)
    return $sformatf("query beat %0d", (addr - job.d.query_base) / 64);
  if (addr >= job.d.nbr_base && addr < job.d.nbr_base + 8 * longint'(round_up(job.d.nbr_count, 8)))
    return $sformatf("list beat %0d", (addr - job.d.nbr_base) / 64);
  if (addr >= JobRingBase && addr < JobRingBase + 128 * longint'(job_size()))
    return $sformatf(
        "descriptor slot %0d beat %0d",
        (addr - JobRingBase) / 128,
        ((addr - JobRingBase) % 128) / 64
    );
  if (addr < job.d.table_base || job.d.value_offset == 0 || job.d.row_stride == 0)
    return $sformatf("address %h", addr);
  offset = addr - job.d.table_base;
  section = offset / job.d.value_offset;
  rest = offset % job.d.value_offset;
  if (section > 3) return $sformatf("address %h", addr);
  if (section >= 2)
    return $sformatf(
        "%s chunk %0d %s %0d beat %0d",
        part[section],
        rest / job.d.chunk_stride,
        table_head_name(job),
        (rest % job.d.chunk_stride) / job.d.head_stride,
        (rest % job.d.head_stride) / 64
    );
  return $sformatf(
      "%s chunk %0d %s %0d row %0d beat %0d",
      part[section],
      rest / job.d.chunk_stride,
      table_head_name(job),
      (rest % job.d.chunk_stride) / job.d.head_stride,
      (rest % job.d.head_stride) / job.d.row_stride,
      (rest % job.d.row_stride) / 64
  );
endfunction

function automatic void describe_job(gxa_job job);
  string list = "";
  $display("  %s, tag %h, abort %s", job.shape(), job.d.tag,
           job.abort_sent ? (job.abort_hit ? "hit" : "missed") : "none");
  foreach (job.nbr_index[n]) list = {list, $sformatf(" %0d", job.nbr_index[n])};
  $display("  table bound %0d, neighbors%s", job.d.table_bound, list);
  foreach (job.faults[f])
  $display("  %s on %s", fault_name(job.faults[f].kind), beat_place(job, job.faults[f].base));
  foreach (job.notes[i]) $display("  %s", job.notes[i]);
endfunction

// ---------------------------------------------------------------------------
// RECORD CHECK
// ---------------------------------------------------------------------------
function automatic void check_record(gxa_job job, record_t r);
  logic [511:0] b = r.beat;
  int status;
  int unsure;
  int unsigned expected_phase = ((checked / cpl_size()) % 2) == 0;
  string who = $sformatf("job %0d (%s)", job.seq, job.name);
  int unsigned errors_before = errors;

  job.record_cycle = r.cycle;
  job.record = b;
  if (job.abort_when_full && !job.abort_sent)
    fail($sformatf("%s: the ports never had every ID in use", who));
  gxa_ref_fault_clear();
  foreach (job.faults[f])
  gxa_ref_fault_add(job.faults[f].base, job.faults[f].size, job.faults[f].kind);
  status = gxa_ref_run(job.desc_addr, int'(job.abort_hit));
  unsure = gxa_ref_unsure();

  if (b[7:0] != status && !((unsure & UnsureTimeout) != 0 && b[7:0] == StatusTimeout))
    fail($sformatf("%s: status expected %0d, seen %0d (detail %0d)", who, status, b[7:0], b[15:8]));
  checks++;
  if ((unsure & UnsureDetail) == 0 && b[7:0] == status)
    expect_eq($sformatf("%s: detail", who), b[15:8], gxa_ref_detail());
  expect_eq($sformatf("%s: phase", who), b[16], expected_phase);
  expect_eq($sformatf("%s: word 0 zero bits", who), b[31:17], 0);
  expect_eq($sformatf("%s: sequence number", who), b[63:32], job.seq);
  expect_eq($sformatf("%s: tag", who), b[95:64], gxa_ref_tag());
  expect_eq($sformatf("%s: ring index", who), b[111:96], job.ring_index);
  if ((unsure & UnsureCounts) == 0 && b[7:0] == status) begin
    expect_eq($sformatf("%s: no-context mask", who), b[127:112], gxa_ref_no_context_mask());
    expect_eq($sformatf("%s: masked neighbors", who), b[143:128], gxa_ref_masked_neighbors());
    expect_eq($sformatf("%s: masked rows", who), b[191:160], gxa_ref_masked_rows());
  end
  expect_eq($sformatf("%s: word 4 zero bits", who), b[159:144], 0);
  expect_eq($sformatf("%s: words 6 to 15", who), b[511:192], 0);

  // output
  if ((unsure & UnsureOutput) == 0 && gxa_ref_out_bytes() != 0 && b[7:0] == status) begin
    int failures;
    int unsigned words = gxa_ref_out_bytes() / 4;
    job.output_words.delete();
    for (int w = 0; w < words; w++) begin
      logic [31:0] word = get_word(job.d.out_base + 4 * longint'(w));
      gxa_ref_dut_write32(w, word);
      if (job.keep_output) job.output_words.push_back(word);
    end
    failures = gxa_ref_check(1);
    checks++;
    if (failures != 0)
      fail($sformatf("%s: %0d output elements fail (%s)", who, failures, job.shape()));
  end
  if (job.keep_image) begin
    job.output_image.delete();
    for (int w = 0; w < job.out_bytes() / 4; w++)
    job.output_image.push_back(get_word(job.d.out_base + 4 * longint'(w)));
  end

  // a rejected descriptor reads nothing of its own job
  if (b[7:0] == StatusDescInvalid || b[7:0] == StatusDescReadError) begin
    foreach (u_mem.rd_log[i]) begin
      if (u_mem.rd_log[i].issue_cycle >= job.post_cycle && u_mem.rd_log[i].addr >= job.region_lo &&
          u_mem.rd_log[i].addr < job.region_hi)
        fail($sformatf(
             "%s: rejected job read %h on port %0d", who, u_mem.rd_log[i].addr, u_mem.rd_log[i].port
             ));
    end
  end

  status_count[b[7:0]]++;
  lifetime_records++;
  if (b[7:0] != StatusOk) begin
    lifetime_errors++;
    irq_error_seen = 1'b1;
  end
  irq_completion_seen = 1'b1;
  last_record = r.cycle;
  if (b[7:0] != status || errors != errors_before || verbose_records)
    $display("cycle %0d: record of %s status %0d detail %0d", r.cycle, who, b[7:0], b[15:8]);
  if (b[7:0] != status || errors != errors_before) describe_job(job);
endfunction

// ---------------------------------------------------------------------------
// JOB LOOP
// ---------------------------------------------------------------------------
task automatic return_records();
  if (cpl_return_delay_max != 0) repeat ($urandom_range(cpl_return_delay_max)) @(posedge clk);
  reg_write(RegCplHead, checked % cpl_size());
endtask

// A record can land while the interrupt is being cleared, before run_jobs has
// checked it, and its error bit is then legitimately set.
function automatic bit failing_record_waiting();
  foreach (records[i]) if (records[i].beat[7:0] != StatusOk) return 1'b1;
  return 1'b0;
endfunction

task automatic clear_irq();
  logic [31:0] status;
  int unsigned waited = 0;
  while (records_acked != record_writes && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  // IRQ_STATUS may be set some cycles after the B handshake, so settle first
  repeat (8) @(posedge clk);
  reg_read(RegIrqStatus, status);
  if (status[IrqBitError] && !irq_error_seen && !failing_record_waiting())
    fail("IRQ_STATUS.ERROR set with no failing record");
  reg_write(RegIrqStatus, status);
  last_irq_clear = cycle;
  irq_completion_seen = 1'b0;
  irq_error_seen = 1'b0;
endtask

// Posts, aborts and checks the jobs, in order, until every record is in. A
// job placed beforehand keeps its layout, so a test can change its memory.
task automatic run_jobs(gxa_job jobs[$]);
  int unsigned next = 0;
  int unsigned done = 0;
  while (done < jobs.size()) begin
    int unsigned new_posts = 0;
    while (next < jobs.size() && inflight.size() < max_inflight && inflight.size() < job_size() - 1) begin
      if (!jobs[next].placed) layout_job(jobs[next]);
      post_job(jobs[next]);
      next++;
      new_posts++;
    end
    if (new_posts != 0) ring_doorbell();

    foreach (inflight[i]) begin
      if (inflight[i].abort_after != 0 && !inflight[i].abort_sent &&
          cycle >= inflight[i].post_cycle + inflight[i].abort_after)
        send_abort(inflight[i]);
      if (inflight[i].abort_when_full && !inflight[i].abort_sent && outstanding[0] >= PortIds &&
          outstanding[1] >= PortIds) begin
        $display("cycle %0d: %0d and %0d bursts outstanding", cycle, outstanding[0],
                 outstanding[1]);
        send_abort(inflight[i]);
      end
    end

    if (records.size() != 0) begin
      check_next_record();
      done++;
    end else begin
      @(posedge clk);
      if (use_irq && records.size() != 0 && records[0].cycle > last_irq_clear + 2 &&
          cycle > records[0].cycle + 64 && !irq)
        fail("irq low 64 cycles after a record landed");
    end
  end
endtask

// Checks the oldest landed record against the oldest job in flight and
// returns its ring entry.
task automatic check_next_record();
  gxa_job job = inflight.pop_front();
  check_record(job, records.pop_front());
  checked++;
  refresh_windows_and_faults();
  return_records();
  if (use_irq && records.size() == 0) clear_irq();
endtask

// Checks records until every posted job has one.
task automatic collect_inflight();
  while (inflight.size() != 0) begin
    if (records.size() != 0) check_next_record();
    else @(posedge clk);
  end
endtask

// ---------------------------------------------------------------------------
// END OF TEST
// ---------------------------------------------------------------------------
task automatic wait_quiet(int unsigned limit = 20_000);
  int unsigned waited = 0;
  while ((u_mem.reads_open() != 0 || u_mem.writes_open() != 0 || outstanding[0] != 0 ||
          outstanding[1] != 0) && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= limit)
    fail($sformatf(
         "bus not quiet after %0d cycles: %0d reads and %0d writes open, %0d and %0d bursts outstanding",
         limit,
         u_mem.reads_open(),
         u_mem.writes_open(),
         outstanding[0],
         outstanding[1]
         ));
  repeat (16) @(posedge clk);
endtask

// Every answered burst was taken whole, nothing stray was lost, nothing was
// written outside a window, and the counters agree with the records.
task automatic final_checks();
  logic [31:0] value;
  int unsigned strays;
  wait_quiet();
  if (records.size() != 0) fail($sformatf("%0d records nobody posted a job for", records.size()));
  expect_eq("record writes on the bus", record_writes, checked);
  foreach (u_mem.rd_log[i]) begin
    if (!u_mem.rd_log[i].unanswered && u_mem.rd_log[i].beats_taken != u_mem.rd_log[i].beats)
      fail($sformatf(
           "read burst at %h port %0d id %0d: %0d of %0d beats taken",
           u_mem.rd_log[i].addr,
           u_mem.rd_log[i].port,
           u_mem.rd_log[i].id,
           u_mem.rd_log[i].beats_taken,
           u_mem.rd_log[i].beats
           ));
  end
  expect_eq("memory model rule violations", u_mem.violations, 0);
  strays = u_mem.stray_sent[0] + u_mem.stray_sent[1];
  reg_expect(RegCntStrayBeats, strays);
  reg_expect(RegCntDroppedWrites, 0);
  reg_expect(RegCntJobs, lifetime_records);
  reg_expect(RegCntErrors, lifetime_errors);
  reg_expect(RegCplTail, checked % cpl_size());
  reg_expect(RegJobHead, posted % job_size());
  reg_expect(RegNextSeq, posted);
  reg_expect(RegStatus, 0, 32'h1 << StatusBitBusy | 32'h1 << StatusBitCplFull);
  if (use_irq) begin
    reg_read(RegIrqStatus, value);
    expect_eq("IRQ_STATUS.COMPLETION", value[IrqBitCompletion], irq_completion_seen);
    expect_eq("IRQ_STATUS.ERROR", value[IrqBitError], irq_error_seen);
    expect_eq("irq pin", irq, value[1:0] != 0);
    clear_irq();
    repeat (4) @(posedge clk);
    expect_eq("irq pin after clearing", irq, 0);
  end
  u_mem.report();
endtask

function automatic void report_statuses();
  string line = "records by status:";
  foreach (status_count[code]) line = {line, $sformatf(" %0d x %0d", code, status_count[code])};
  $display("%s", line);
endfunction

task automatic report_accuracy(bit required);
  int unsigned elements = gxa_ref_stat_elements();
  int unsigned misses = gxa_ref_stat_ulp_misses();
  real inside_ulp = elements != 0 ? 100.0 * (elements - misses) / elements : 0.0;
  $display(
      "accuracy: %0d elements, %0.2f%% within 1 BF16 ulp (target 99%%), worst %0.3f of 2^-9 x max|V|",
      elements, inside_ulp, gxa_ref_stat_worst_error());
  if (required && (elements == 0 || inside_ulp < 99.0))
    fail($sformatf("%0.2f%% of elements within 1 BF16 ulp, 99%% required", inside_ulp));
endtask

task automatic finish_test();
  $display("%0d checks, %0d errors", checks, errors);
  // The failing branch is an else, because some simulators run on past
  // $finish to the end of the time step.
  if (errors == 0) begin
    $display("TEST PASSED %s", test_name);
    $finish;
  end else begin
    $display("TEST FAILED %s", test_name);
    $fatal(1, "%0d errors", errors);
  end
endtask

// ---------------------------------------------------------------------------
// START
// ---------------------------------------------------------------------------
task automatic start_test(string name);
  test_name = name;
  gxa_ref_reset();
  rst_n = 1'b0;
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  kick();
  reg_expect(RegId, IdValue);
  reg_expect(RegVersion, VersionValue);
endtask

// Starts a reset at the next edge, holds it, and begins a register read in
// the first cycle after it ends.
task automatic reset_in_traffic(int unsigned hold_cycles, output logic [31:0] first_read);
  logic [1:0] resp;
  watch_enable = 1'b0;
  @(posedge clk);
  rst_n <= 1'b0;
  s_axil_awvalid <= 1'b0;
  s_axil_wvalid <= 1'b0;
  s_axil_arvalid <= 1'b0;
  s_axil_bready <= 1'b0;
  s_axil_rready <= 1'b0;
  repeat (hold_cycles) @(posedge clk);
  rst_n <= 1'b1;
  s_axil_araddr <= RegId;
  s_axil_arvalid <= 1'b1;
  s_axil_rready <= 1'b1;
  do @(posedge clk); while (!s_axil_arready);
  s_axil_arvalid <= 1'b0;
  while (!s_axil_rvalid) @(posedge clk);
  first_read = s_axil_rdata;
  resp = s_axil_rresp;
  s_axil_rready <= 1'b0;
  expect_eq("RRESP of the first read after reset", resp, RespOkay);
  u_mem.clear_logs();
  inflight.delete();
  records.delete();
  foreach (region_owner[i]) region_owner[i] = null;
  posted = 0;
  checked = 0;
  record_writes = 0;
  records_acked = 0;
  lifetime_records = 0;
  lifetime_errors = 0;
  irq_completion_seen = 1'b0;
  irq_error_seen = 1'b0;
  cpl_head_sw = 0;
  kick();
endtask

// ---------------------------------------------------------------------------
// JOB SHORTHAND
// ---------------------------------------------------------------------------
function automatic void set_group(gxa_job job, int unsigned group);
  job.d.group_size_m1 = 4'(group - 1);
endfunction

function automatic gxa_job make_job(string name, int unsigned queries, int unsigned heads,
                                    int unsigned dim, int unsigned neighbors,
                                    int unsigned chunk_len, kv_fmt_e kv_fmt = KvBf16,
                                    out_fmt_e out_fmt = OutFp32, mode_e mode = ModeAttention,
                                    int unsigned group = 1);
  gxa_job job = new(name);
  job.d.query_count = 8'(queries);
  job.d.head_count = 8'(heads);
  job.d.head_dim = 8'(dim);
  job.d.nbr_count = 8'(neighbors);
  job.d.chunk_len = 9'(chunk_len);
  job.d.kv_fmt = kv_fmt;
  job.d.out_fmt = out_fmt;
  job.d.mode = mode;
  set_group(job, group);
  return job;
endfunction

function automatic gxa_job random_job(string name, int unsigned max_tokens = 1024);
  int unsigned dims[4] = '{32, 64, 96, 128};
  gxa_job job = new(name);
  job.d.query_count =
      8'($urandom_range(3) == 0 ? $urandom_range(MaxQueries, 1) : $urandom_range(16, 1));
  job.d.head_count = 8'($urandom_range(3) == 0 ? $urandom_range(4, 1) : 1);
  job.d.head_dim = 8'(dims[$urandom_range(3)]);
  job.d.nbr_count = 8'($urandom_range(8, 1));
  job.d.chunk_len = 9'($urandom_range(max_tokens / job.d.nbr_count, 1));
  if (job.d.chunk_len > MaxChunkLen) job.d.chunk_len = MaxChunkLen;
  job.d.kv_fmt = kv_fmt_e'($urandom_range(3));
  job.d.out_fmt = out_fmt_e'($urandom_range(1));
  job.d.mode = $urandom_range(3) != 0 ? ModeAttention : mode_e'($urandom_range(3, 1));
  job.d.bias_en = $urandom_range(1);
  job.d.nan_propagate = $urandom_range(4) == 0;
  job.scale = uniform(0.05, 0.5);

  // Grouped attention in about a quarter of attention jobs. The head count
  // drawn above becomes the key/value head count, so every earlier draw stays.
  if (job.d.mode == ModeAttention && $urandom_range(3) == 0 &&
      MaxHeads / job.d.head_count >= 2) begin
    int unsigned most = MaxHeads / job.d.head_count;
    int unsigned group = $urandom_range(most < MaxGroupSize ? most : MaxGroupSize, 2);
    job.d.head_count = 8'(group * job.d.head_count);
    set_group(job, group);
  end
  return job;
endfunction

// ---------------------------------------------------------------------------
// COPY JOBS
// ---------------------------------------------------------------------------
// Addresses of the copy job that hold what addr holds for the grouped job.
// A table address goes to every query head of its key/value head. The
// descriptor slot is not mapped, because the copy's slot is known only when
// it is posted.
function automatic void copied_addresses(gxa_job grouped, gxa_job copy, longint unsigned addr,
                                         output longint unsigned to[$]);
  longint unsigned query_bytes =
      2 * longint'(grouped.d.head_count) * grouped.d.query_count * grouped.d.head_dim;
  longint unsigned list_bytes = 8 * round_up(grouped.d.nbr_count, 8);
  longint unsigned table_bytes = 4 * longint'(grouped.d.value_offset);
  to.delete();
  if (grouped.d.mode == ModeAttention && addr >= grouped.d.query_base &&
      addr < grouped.d.query_base + query_bytes) begin
    to.push_back(copy.d.query_base + (addr - grouped.d.query_base));
  end else if (addr >= grouped.d.nbr_base && addr < grouped.d.nbr_base + list_bytes) begin
    to.push_back(copy.d.nbr_base + (addr - grouped.d.nbr_base));
  end else if (addr >= grouped.d.table_base && addr < grouped.d.table_base + table_bytes) begin
    longint unsigned offset = addr - grouped.d.table_base;
    longint unsigned section = offset / grouped.d.value_offset;
    longint unsigned rest = offset % grouped.d.value_offset;
    longint unsigned chunk = rest / grouped.d.chunk_stride;
    longint unsigned kv_head = (rest % grouped.d.chunk_stride) / grouped.d.head_stride;
    longint unsigned head_offset = rest % grouped.d.head_stride;
    for (int g = 0; g < grouped.group_size(); g++) begin
      longint unsigned head = kv_head * grouped.group_size() + g;
      if (head < grouped.d.head_count)
        to.push_back(copy.d.table_base + section * copy.d.value_offset +
                     chunk * copy.d.chunk_stride + head * copy.d.head_stride + head_offset);
    end
  end else if (addr + 64 >= grouped.d.out_base &&
               addr < grouped.d.out_base + grouped.d.out_size + 64) begin
    to.push_back(copy.d.out_base + addr - grouped.d.out_base);
  end
endfunction

function automatic void copy_beats(longint unsigned from, longint unsigned to,
                                   longint unsigned bytes);
  for (longint unsigned b = 0; b < bytes; b += 64) put_beat(to + b, u_mem.read_beat(from + b));
endfunction

// The G = 1 job that must report exactly what the grouped job reports: every
// query head gets its own copy of its key/value head's rows and scales, and
// every fault of the grouped job's data is placed on the copied beats. The
// grouped job is laid out first if it is not yet, and must own its table and
// queries. Faults and memory changes made on the grouped job after this call
// are not copied.
function automatic gxa_job copy_job(gxa_job grouped, string name = "");
  gxa_job copy = new(name != "" ? name : {grouped.name, " copy"});
  int unsigned group = grouped.group_size();
  int unsigned fp;
  int unsigned scale_bytes;

  if (!grouped.placed) layout_job(grouped);
  if (grouped.share_table != 0 || grouped.share_queries != 0)
    fail($sformatf("%s: a copy needs the grouped job's own table and queries", grouped.name));
  copy.d = grouped.d;
  copy.d.group_size_m1 = '0;
  copy.d.tag = $urandom;
  copy.table_chunks = grouped.table_chunks;
  copy.nbr_index = grouped.nbr_index;
  copy.nbr_bias = grouped.nbr_bias;
  copy.scale = grouped.scale;
  copy.out_offset = grouped.out_offset;
  copy.fill = 1'b0;
  copy.keep_image = 1'b1;
  grouped.keep_image = 1'b1;
  layout_job(copy);
  if (table_max_abs.exists(grouped.d.table_base))
    table_max_abs[copy.d.table_base] = table_max_abs[grouped.d.table_base];

  // queries and list, beat for beat
  if (grouped.d.mode == ModeAttention)
    copy_beats(grouped.d.query_base, copy.d.query_base,
               round_up(2 * longint'(grouped.d.head_count) * grouped.d.query_count *
                        grouped.d.head_dim, 64));
  copy_beats(grouped.d.nbr_base, copy.d.nbr_base, 8 * round_up(grouped.d.nbr_count, 8));

  // rows and scale vectors of each query head's key/value head
  fp = grouped.footprint();
  scale_bytes = int'(round_up(4 * grouped.d.chunk_len, 64));
  for (int n = 0; n < grouped.table_chunks; n++) begin
    for (int h = 0; h < grouped.d.head_count; h++) begin
      int unsigned kv_head = grouped.kv_head_of(h);
      for (int r = 0; r < grouped.d.chunk_len; r++) begin
        copy_beats(row_addr(grouped, n, kv_head, r, 0), row_addr(copy, n, h, r, 0), fp);
        copy_beats(row_addr(grouped, n, kv_head, r, 1), row_addr(copy, n, h, r, 1), fp);
      end
      if (grouped.d.kv_fmt == KvInt8) begin
        copy_beats(row_addr(grouped, n, kv_head, 0, 0) + grouped.d.kscale_offset,
                   row_addr(copy, n, h, 0, 0) + copy.d.kscale_offset, scale_bytes);
        copy_beats(row_addr(grouped, n, kv_head, 0, 0) + grouped.d.vscale_offset,
                   row_addr(copy, n, h, 0, 0) + copy.d.vscale_offset, scale_bytes);
      end
    end
  end

  // faults, beat by beat
  foreach (grouped.faults[f]) begin
    for (longint unsigned b = 0; b < grouped.faults[f].size; b += 64) begin
      longint unsigned to[$];
      copied_addresses(grouped, copy, grouped.faults[f].base + b, to);
      if (to.size() == 0)
        copy.notes.push_back($sformatf(
                             "%s on %s not copied",
                             fault_name(grouped.faults[f].kind),
                             beat_place(grouped, grouped.faults[f].base + b)
                             ));
      foreach (to[i]) add_fault(copy, to[i], 64, grouped.faults[f].kind);
    end
  end
  foreach (grouped.notes[i]) copy.notes.push_back({"copied: ", grouped.notes[i]});
  return copy;
endfunction

// The reference model on both jobs, from descriptor images at spare
// addresses below the job ring, so the copy rule is checked on the model
// and the copy builder before the engine runs either job.
function automatic void check_copy_model(gxa_job grouped, gxa_job copy);
  gxa_job pair[2] = '{grouped, copy};
  int results[2][5];
  logic [31:0] words[2][$];
  string who = $sformatf("model copy rule, %s against %s", grouped.name, copy.name);
  for (int i = 0; i < 2; i++) begin
    longint unsigned addr = JobRingBase - 128 * longint'(2 - i);
    ref_write_words(addr, pair[i].desc_image);
    gxa_ref_fault_clear();
    foreach (pair[i].faults[f])
    gxa_ref_fault_add(pair[i].faults[f].base, pair[i].faults[f].size, pair[i].faults[f].kind);
    results[i] = '{gxa_ref_run(addr, 0), gxa_ref_detail(), gxa_ref_masked_neighbors(),
                   gxa_ref_masked_rows(), gxa_ref_no_context_mask()};
    for (int w = 0; w < gxa_ref_out_bytes() / 4; w++) words[i].push_back(gxa_ref_out_word(w));
  end
  gxa_ref_fault_clear();
  expect_eq($sformatf("%s: status", who), results[0][0], results[1][0]);
  expect_eq($sformatf("%s: detail", who), results[0][1], results[1][1]);
  expect_eq($sformatf("%s: masked neighbors", who), results[0][2], results[1][2]);
  expect_eq($sformatf("%s: masked rows", who), results[0][3], results[1][3]);
  expect_eq($sformatf("%s: no-context mask", who), results[0][4], results[1][4]);
  expect_eq($sformatf("%s: output words", who), words[0].size(), words[1].size());
  if (words[0] != words[1]) fail($sformatf("%s: output words differ", who));
  $display("%s: status %0d, %0d and %0d masked neighbors and rows, no-context mask %h", who,
           results[0][0], results[0][2], results[0][3], results[0][4]);
endfunction

// The copy rule: equal status and detail, and where the specification
// defines them, equal counts, no-context mask and output words.
function automatic void check_copy(gxa_job grouped, gxa_job copy);
  string who = $sformatf("copy rule, %s against %s", grouped.name, copy.name);
  logic [7:0] status = grouped.record[7:0];
  int unsigned differ = 0;
  if (grouped.record_cycle == 0 || copy.record_cycle == 0) begin
    fail($sformatf("%s: a record is missing", who));
    return;
  end
  expect_eq($sformatf("%s: status", who), status, copy.record[7:0]);
  expect_eq($sformatf("%s: detail", who), grouped.record[15:8], copy.record[15:8]);
  if (!(status inside {StatusOk, StatusNoContext, StatusNonfiniteResult, StatusNonfiniteInput,
                       StatusWriteError}) || copy.record[7:0] != status)
    return;
  expect_eq($sformatf("%s: no-context mask", who), grouped.record[127:112], copy.record[127:112]);
  expect_eq($sformatf("%s: masked neighbors", who), grouped.record[143:128],
            copy.record[143:128]);
  expect_eq($sformatf("%s: masked rows", who), grouped.record[191:160], copy.record[191:160]);
  checks++;
  if (copy.output_image.size() != grouped.output_image.size() || grouped.output_image.size() == 0) begin
    fail($sformatf("%s: output images of %0d and %0d words", who, grouped.output_image.size(),
                   copy.output_image.size()));
    return;
  end
  foreach (grouped.output_image[w]) begin
    if (grouped.output_image[w] !== copy.output_image[w]) begin
      differ++;
      if (differ <= 8)
        fail($sformatf("%s: output word %0d is %h, the copy's %h", who, w,
                       grouped.output_image[w], copy.output_image[w]));
    end
  end
  if (differ > 8) fail($sformatf("%s: %0d output words differ in all", who, differ));
endfunction

// ---------------------------------------------------------------------------
// WATCHDOG PROCESS
// ---------------------------------------------------------------------------
always @(posedge clk) begin
  if (cycle - last_progress > watchdog_limit) begin
    $display("ERROR cycle %0d: watchdog, no progress for %0d cycles", cycle, watchdog_limit);
    $display("  %0d and %0d read bursts outstanding, %0d records waiting", outstanding[0],
             outstanding[1], records.size());
    foreach (inflight[i]) begin
      $display("  job %0d in flight, posted at cycle %0d", inflight[i].seq, inflight[i].post_cycle);
      describe_job(inflight[i]);
    end
    $display("TEST FAILED %s (%0d errors before the watchdog)", test_name, errors);
    $fatal(1, "watchdog");
  end
end
