// AXI4 memory model for the two read masters and the write master of gxa_top.
// Port numbers are ints that index two-entry arrays.
/* verilator lint_off UNUSEDSIGNAL */
module gxa_axi_mem
  import gxa_axi_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // READ PORT 0
    input  logic         m0_axi_arvalid,
    output logic         m0_axi_arready,
    input  logic [  5:0] m0_axi_arid,
    input  logic [ 63:0] m0_axi_araddr,
    input  logic [  7:0] m0_axi_arlen,
    input  logic [  2:0] m0_axi_arsize,
    input  logic [  1:0] m0_axi_arburst,
    input  logic [  3:0] m0_axi_arcache,
    input  logic [  2:0] m0_axi_arprot,
    output logic         m0_axi_rvalid,
    input  logic         m0_axi_rready,
    output logic [  5:0] m0_axi_rid,
    output logic [511:0] m0_axi_rdata,
    output logic [  1:0] m0_axi_rresp,
    output logic         m0_axi_rlast,
    output logic [  0:0] m0_axi_ruser,

    // READ PORT 1
    input  logic         m1_axi_arvalid,
    output logic         m1_axi_arready,
    input  logic [  5:0] m1_axi_arid,
    input  logic [ 63:0] m1_axi_araddr,
    input  logic [  7:0] m1_axi_arlen,
    input  logic [  2:0] m1_axi_arsize,
    input  logic [  1:0] m1_axi_arburst,
    input  logic [  3:0] m1_axi_arcache,
    input  logic [  2:0] m1_axi_arprot,
    output logic         m1_axi_rvalid,
    input  logic         m1_axi_rready,
    output logic [  5:0] m1_axi_rid,
    output logic [511:0] m1_axi_rdata,
    output logic [  1:0] m1_axi_rresp,
    output logic         m1_axi_rlast,
    output logic [  0:0] m1_axi_ruser,

    // WRITE PORT
    input  logic         m_axi_awvalid,
    output logic         m_axi_awready,
    input  logic [  5:0] m_axi_awid,
    input  logic [ 63:0] m_axi_awaddr,
    input  logic [  7:0] m_axi_awlen,
    input  logic [  2:0] m_axi_awsize,
    input  logic [  1:0] m_axi_awburst,
    input  logic [  3:0] m_axi_awcache,
    input  logic [  2:0] m_axi_awprot,
    input  logic         m_axi_wvalid,
    output logic         m_axi_wready,
    input  logic [511:0] m_axi_wdata,
    input  logic [ 63:0] m_axi_wstrb,
    input  logic         m_axi_wlast,
    output logic         m_axi_bvalid,
    input  logic         m_axi_bready,
    output logic [  5:0] m_axi_bid,
    output logic [  1:0] m_axi_bresp
);

  localparam int Ports = 2;
  localparam int Ids = 64;
  localparam longint unsigned PageBytes = 4096;

  typedef struct {
    int              serial;
    int              id;
    longint unsigned addr;
    int              len;
    int              beat;
    longint unsigned ready_cycle;
    bit              unanswered;
    int              log_index;
  } rd_burst_t;

  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    int              beat;
  } wr_burst_t;

  typedef struct {
    logic [511:0] data;
    logic [63:0]  strb;
    logic         last;
  } wr_beat_t;

  typedef struct {
    int              id;
    logic [1:0]      resp;
    longint unsigned ready_cycle;
  } wr_resp_t;

  // CONFIGURATION AND STATE
  rd_cfg_t rd_cfg[Ports];
  wr_cfg_t wr_cfg;
  fault_range_t faults[$];
  window_t windows[$];
  bit window_check = 1'b1;

  logic [511:0] mem[longint unsigned];  // by beat number
  int drawn[longint unsigned];  // rate-drawn fault kind by beat number, 0 for none

  rd_log_t rd_log[$];
  int unsigned beat_reads[Ports][longint unsigned];  // beats taken, by port and beat number
  wr_log_t wr_log[$];
  fault_log_t fault_log[$];
  int unsigned violations;
  int unsigned stray_sent[Ports];
  longint unsigned cycle;

  rd_burst_t pending[Ports][$];
  int serial_next;
  int presented[Ports];  // serial of the beat on R, -1 for a stray beat
  wr_burst_t aw_queue[$];
  wr_beat_t w_queue[$];
  wr_resp_t b_queue[$];

  // PORT ARRAYS
  logic ar_valid[Ports];
  logic [5:0] ar_id[Ports];
  logic [63:0] ar_addr[Ports];
  logic [7:0] ar_len[Ports];
  logic [2:0] ar_size[Ports];
  logic [1:0] ar_burst[Ports];
  logic [3:0] ar_cache[Ports];
  logic [2:0] ar_prot[Ports];
  logic r_ready[Ports];
  logic ar_ready_q[Ports];
  logic ar_ready[Ports];
  logic stray_busy_q[Ports];
  logic [5:0] stray_id_q[Ports];
  logic r_valid_q[Ports];
  logic [5:0] r_id_q[Ports];
  logic [511:0] r_data_q[Ports];
  logic [1:0] r_resp_q[Ports];
  logic r_last_q[Ports];
  logic r_poison_q[Ports];

  assign ar_valid[0] = m0_axi_arvalid;
  assign ar_id[0] = m0_axi_arid;
  assign ar_addr[0] = m0_axi_araddr;
  assign ar_len[0] = m0_axi_arlen;
  assign ar_size[0] = m0_axi_arsize;
  assign ar_burst[0] = m0_axi_arburst;
  assign ar_cache[0] = m0_axi_arcache;
  assign ar_prot[0] = m0_axi_arprot;
  assign r_ready[0] = m0_axi_rready;
  // A stray beat waiting on R holds back an AR of its own ID, so that the
  // stray beat can never be taken for that burst's first beat.
  for (genvar p = 0; p < Ports; p++) begin : g_ready
    assign ar_ready[p] = ar_ready_q[p] && !(stray_busy_q[p] && ar_id[p] == stray_id_q[p]);
  end

  assign m0_axi_arready = ar_ready[0];
  assign m0_axi_rvalid = r_valid_q[0];
  assign m0_axi_rid = r_id_q[0];
  assign m0_axi_rdata = r_data_q[0];
  assign m0_axi_rresp = r_resp_q[0];
  assign m0_axi_rlast = r_last_q[0];
  assign m0_axi_ruser = r_poison_q[0];

  assign ar_valid[1] = m1_axi_arvalid;
  assign ar_id[1] = m1_axi_arid;
  assign ar_addr[1] = m1_axi_araddr;
  assign ar_len[1] = m1_axi_arlen;
  assign ar_size[1] = m1_axi_arsize;
  assign ar_burst[1] = m1_axi_arburst;
  assign ar_cache[1] = m1_axi_arcache;
  assign ar_prot[1] = m1_axi_arprot;
  assign r_ready[1] = m1_axi_rready;
  assign m1_axi_arready = ar_ready[1];
  assign m1_axi_rvalid = r_valid_q[1];
  assign m1_axi_rid = r_id_q[1];
  assign m1_axi_rdata = r_data_q[1];
  assign m1_axi_rresp = r_resp_q[1];
  assign m1_axi_rlast = r_last_q[1];
  assign m1_axi_ruser = r_poison_q[1];

  initial begin
    rd_cfg[0] = rd_cfg_default();
    rd_cfg[1] = rd_cfg_default();
    wr_cfg = wr_cfg_default();
  end

  // BACKDOOR
  function automatic void write_beat(longint unsigned addr, logic [511:0] data);
    mem[addr>>6] = data;
  endfunction

  function automatic logic [511:0] read_beat(longint unsigned addr);
    return mem.exists(addr >> 6) ? mem[addr>>6] : '0;
  endfunction

  function automatic void write_word(longint unsigned addr, logic [31:0] data);
    logic [511:0] beat;
    int unsigned lane;
    beat = read_beat(addr);
    lane = int'(addr[5:2]);
    beat[lane*32+:32] = data;
    mem[addr>>6] = beat;
  endfunction

  function automatic logic [31:0] read_word(longint unsigned addr);
    logic [511:0] beat;
    int unsigned lane;
    beat = read_beat(addr);
    lane = int'(addr[5:2]);
    return beat[lane*32+:32];
  endfunction

  function automatic void set_read_config(int port, rd_cfg_t cfg);
    rd_cfg[port] = cfg;
  endfunction

  function automatic void set_write_config(wr_cfg_t cfg);
    wr_cfg = cfg;
  endfunction

  function automatic void add_fault(longint unsigned base, longint unsigned size, int kind);
    fault_range_t f;
    f.base = base;
    f.size = size;
    f.kind = kind;
    faults.push_back(f);
  endfunction

  function automatic void clear_faults();
    faults.delete();
    drawn.delete();
  endfunction

  function automatic void add_window(longint unsigned base, longint unsigned size);
    window_t w;
    w.base = base;
    w.size = size;
    windows.push_back(w);
  endfunction

  function automatic void clear_windows();
    windows.delete();
  endfunction

  function automatic void clear_logs();
    rd_log.delete();
    clear_read_counts();
    wr_log.delete();
    fault_log.delete();
    violations = 0;
    stray_sent[0] = 0;
    stray_sent[1] = 0;
  endfunction

  // READ COUNTS
  // Every R beat the master takes counts once on its address, stray beats
  // excepted. A port below 0 sums both ports.
  function automatic void clear_read_counts();
    beat_reads[0].delete();
    beat_reads[1].delete();
  endfunction

  function automatic int unsigned reads_of_beat(longint unsigned addr, int port = -1);
    longint unsigned key = addr >> 6;
    int unsigned count = 0;
    for (int p = 0; p < Ports; p++)
    if ((port < 0 || port == p) && beat_reads[p].exists(key)) count += beat_reads[p][key];
    return count;
  endfunction

  // Beats taken from the beats that overlap base to base + size - 1.
  function automatic longint unsigned beats_read(longint unsigned base, longint unsigned size,
                                                 int port = -1);
    longint unsigned total = 0;
    if (size == 0) return 0;
    for (longint unsigned beat = base >> 6; beat <= (base + size - 1) >> 6; beat++)
    total += reads_of_beat(beat << 6, port);
    return total;
  endfunction

  // Bursts accepted but not fully taken, never-answered ones left out.
  function automatic int reads_open();
    int open = 0;
    foreach (rd_log[i])
    if (!rd_log[i].done && !(rd_log[i].unanswered && rd_cfg[rd_log[i].port].late_cycles == 0))
      open++;
    return open;
  endfunction

  function automatic int writes_open();
    return aw_queue.size() + w_queue.size() + b_queue.size();
  endfunction

  function automatic void report();
    int unanswered = 0;
    foreach (rd_log[i]) if (rd_log[i].unanswered) unanswered++;
    $display(
        "gxa_axi_mem: %0d read bursts (%0d unanswered, %0d open), %0d stray beats, %0d write beats, %0d rule violations",
        rd_log.size(), unanswered, reads_open(), stray_sent[0] + stray_sent[1], wr_log.size(),
        violations);
  endfunction

  // RULES
  function automatic void violation(string what);
    violations++;
    $display("gxa_axi_mem: cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit chance_pct(int unsigned pct);
    return pct != 0 && $urandom_range(99) < pct;
  endfunction

  function automatic bit chance_ppm(int unsigned ppm);
    return ppm != 0 && $urandom_range(999_999) < ppm;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return high > low ? $urandom_range(high, low) : low;
  endfunction

  function automatic int range_kind(longint unsigned addr, int kind);
    longint unsigned beat = addr & ~64'h3f;
    foreach (faults[i])
    if (faults[i].kind == kind && beat >= faults[i].base && beat - faults[i].base < faults[i].size)
      return 1;
    return 0;
  endfunction

  function automatic void check_read(int p, longint unsigned addr, int len, int size, int burst,
                                     int cache, int prot);
    string port = $sformatf("read port %0d", p);
    if (burst != 1) violation($sformatf("%s: burst type %0d is not INCR", port, burst));
    if (size != 6) violation($sformatf("%s: size %0d is not 64 bytes", port, size));
    if (len > 3) violation($sformatf("%s: %0d beats, at most 4 allowed", port, len + 1));
    if (addr[5:0] != 0) violation($sformatf("%s: address %h not beat aligned", port, addr));
    if (addr / PageBytes != (addr + 64 * (longint'(len) + 1) - 1) / PageBytes)
      violation($sformatf("%s: burst at %h crosses 4 KiB", port, addr));
    if (cache != 3) violation($sformatf("%s: arcache %b", port, cache[3:0]));
    if (prot != 0) violation($sformatf("%s: arprot %0d", port, prot));
  endfunction

  // READ PORTS
  function automatic void accept_read(int p);
    rd_burst_t b;
    rd_log_t entry;
    int latency;
    check_read(p, ar_addr[p], int'(ar_len[p]), int'(ar_size[p]), int'(ar_burst[p]),
               int'(ar_cache[p]), int'(ar_prot[p]));
    b.serial = serial_next++;
    b.id = int'(ar_id[p]);
    b.addr = ar_addr[p];
    b.len = int'(ar_len[p]);
    b.beat = 0;
    latency = int'(pick(rd_cfg[p].latency_min, rd_cfg[p].latency_max));
    b.unanswered = chance_ppm(rd_cfg[p].unanswered_ppm);
    for (int i = 0; i <= b.len; i++)
    if (range_kind(b.addr + 64 * i, FaultUnanswered) != 0) b.unanswered = 1'b1;
    b.ready_cycle = cycle + longint'(latency);
    if (b.unanswered) begin
      b.ready_cycle = rd_cfg[p].late_cycles != 0 ? cycle + longint'(rd_cfg[p].late_cycles) : '1;
      for (int i = 0; i <= b.len; i++) log_fault(p, b.addr + 64 * i, FaultUnanswered);
    end
    entry.port = p;
    entry.id = b.id;
    entry.addr = b.addr;
    entry.beats = b.len + 1;
    entry.issue_cycle = cycle;
    entry.done_cycle = 0;
    entry.beats_taken = 0;
    entry.unanswered = b.unanswered;
    entry.done = 1'b0;
    b.log_index = rd_log.size();
    rd_log.push_back(entry);
    pending[p].push_back(b);
  endfunction

  function automatic void log_fault(int p, longint unsigned addr, int kind);
    fault_log_t f;
    f.port = p;
    f.addr = addr;
    f.kind = kind;
    fault_log.push_back(f);
  endfunction

  // The fate of a beat address is drawn once and kept, so a reference model
  // told about it afterwards sees the same fault on any later read.
  function automatic int rate_fault(int p, longint unsigned addr);
    longint unsigned key = addr >> 6;
    int kind = 0;
    if (drawn.exists(key)) return drawn[key];
    if (chance_ppm(rd_cfg[p].slverr_ppm)) kind = FaultSlverr;
    else if (chance_ppm(rd_cfg[p].decerr_ppm)) kind = FaultDecerr;
    else if (chance_ppm(rd_cfg[p].poison_ppm)) kind = FaultPoison;
    if (kind != 0) log_fault(p, addr, kind);
    drawn[key] = kind;
    return kind;
  endfunction

  function automatic bit eligible(int p, int i);
    rd_burst_t b = pending[p][i];
    if (b.ready_cycle > cycle) return 1'b0;
    for (int j = 0; j < i; j++) if (pending[p][j].id == b.id) return 1'b0;
    return 1'b1;
  endfunction

  // Index of the burst that sends the next beat, or -1.
  function automatic int choose(int p);
    int candidates[$];
    for (int i = 0; i < pending[p].size(); i++) begin
      if (pending[p][i].beat != 0 && !rd_cfg[p].interleave) return i;
    end
    // In order, a burst left unanswered is passed over, and the same-ID rule
    // still holds back any later burst of its ID.
    if (!rd_cfg[p].out_of_order) begin
      for (int i = 0; i < pending[p].size(); i++) begin
        if (pending[p][i].unanswered && pending[p][i].ready_cycle > cycle) continue;
        return eligible(p, i) ? i : -1;
      end
      return -1;
    end
    for (int i = 0; i < pending[p].size(); i++) if (eligible(p, i)) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int stray_id(int p);
    bit busy[Ids];
    int free_ids[$];
    for (int i = 0; i < pending[p].size(); i++) busy[pending[p][i].id] = 1'b1;
    for (int id = 0; id < Ids; id++) if (!busy[id]) free_ids.push_back(id);
    if (free_ids.size() == 0) return -1;
    return free_ids[$urandom_range(free_ids.size()-1)];
  endfunction

  // Next beat of a port, staged here and registered by the port's process.
  logic [5:0] next_id[Ports];
  logic [511:0] next_data[Ports];
  logic [1:0] next_resp[Ports];
  logic next_last[Ports];
  logic next_poison[Ports];

  // Returns 1 when a beat is staged.
  function automatic bit present(int p);
    int i;
    int id;
    int kind;
    longint unsigned addr;
    if (chance_pct(rd_cfg[p].rvalid_stall)) return 1'b0;
    if (chance_ppm(rd_cfg[p].stray_ppm)) begin
      id = stray_id(p);
      if (id >= 0) begin
        presented[p] = -1;
        next_id[p]   = 6'(id);
        for (int w = 0; w < 16; w++) next_data[p][w*32+:32] = $urandom();
        next_resp[p]   = 2'b00;
        next_last[p]   = 1'b1;
        next_poison[p] = 1'b0;
        return 1'b1;
      end
    end
    i = choose(p);
    if (i < 0) return 1'b0;
    addr = pending[p][i].addr + 64 * longint'(pending[p][i].beat);
    kind = rate_fault(p, addr);
    presented[p] = pending[p][i].serial;
    next_id[p] = 6'(pending[p][i].id);
    next_data[p] = read_beat(addr);
    if (range_kind(addr, FaultSlverr) != 0 || kind == FaultSlverr) next_resp[p] = 2'b10;
    else if (range_kind(addr, FaultDecerr) != 0 || kind == FaultDecerr) next_resp[p] = 2'b11;
    else next_resp[p] = 2'b00;
    next_last[p]   = pending[p][i].beat == pending[p][i].len;
    next_poison[p] = range_kind(addr, FaultPoison) != 0 || kind == FaultPoison;
    return 1'b1;
  endfunction

  function automatic void take(int p);
    if (presented[p] < 0) begin
      stray_sent[p]++;
      return;
    end
    for (int i = 0; i < pending[p].size(); i++) begin
      if (pending[p][i].serial != presented[p]) continue;
      rd_log[pending[p][i].log_index].beats_taken++;
      beat_reads[p][(pending[p][i].addr >> 6) + longint'(pending[p][i].beat)]++;
      if (pending[p][i].beat == pending[p][i].len) begin
        rd_log[pending[p][i].log_index].done = 1'b1;
        rd_log[pending[p][i].log_index].done_cycle = cycle;
        pending[p].delete(i);
      end else begin
        pending[p][i].beat++;
      end
      return;
    end
  endfunction

  // Payload held by the master while valid waits for ready.
  logic ar_wait[Ports];
  logic [63:0] ar_addr_hold[Ports];
  logic [5:0] ar_id_hold[Ports];
  logic [7:0] ar_len_hold[Ports];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        pending[p].delete();
        ar_wait[p] <= 1'b0;
        ar_ready_q[p] <= 1'b0;
        stray_busy_q[p] <= 1'b0;
        r_valid_q[p] <= 1'b0;
        r_id_q[p] <= '0;
        r_data_q[p] <= '0;
        r_resp_q[p] <= '0;
        r_last_q[p] <= 1'b0;
        r_poison_q[p] <= 1'b0;
      end
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (ar_wait[p] && (!ar_valid[p] || ar_addr[p] != ar_addr_hold[p] ||
                           ar_id[p] != ar_id_hold[p] || ar_len[p] != ar_len_hold[p]))
          violation($sformatf("read port %0d: AR changed or dropped before ARREADY", p));
        ar_wait[p] <= ar_valid[p] && !ar_ready[p];
        ar_addr_hold[p] <= ar_addr[p];
        ar_id_hold[p] <= ar_id[p];
        ar_len_hold[p] <= ar_len[p];
        if (ar_valid[p] && ar_ready[p]) accept_read(p);
        ar_ready_q[p] <= !chance_pct(rd_cfg[p].arready_stall);

        if (r_valid_q[p] && r_ready[p]) take(p);
        if (!r_valid_q[p] || r_ready[p]) begin
          if (present(p)) begin
            r_valid_q[p] <= 1'b1;
            r_id_q[p] <= next_id[p];
            r_data_q[p] <= next_data[p];
            r_resp_q[p] <= next_resp[p];
            r_last_q[p] <= next_last[p];
            r_poison_q[p] <= next_poison[p];
            stray_busy_q[p] <= presented[p] < 0;
            stray_id_q[p] <= next_id[p];
          end else begin
            r_valid_q[p] <= 1'b0;
            stray_busy_q[p] <= 1'b0;
          end
        end
      end
    end
  end

  // WRITE PORT
  logic aw_ready_q;
  logic w_ready_q;
  logic b_valid_q;
  logic [5:0] b_id_q;
  logic [1:0] b_resp_q;
  logic aw_wait;
  logic [63:0] aw_addr_hold;
  logic [7:0] aw_len_hold;
  logic w_wait;
  logic [511:0] w_data_hold;
  logic w_last_hold;

  assign m_axi_awready = aw_ready_q;
  assign m_axi_wready = w_ready_q;
  assign m_axi_bvalid = b_valid_q;
  assign m_axi_bid = b_id_q;
  assign m_axi_bresp = b_resp_q;

  function automatic void accept_write_address();
    wr_burst_t b;
    string port = "write port";
    longint unsigned addr = m_axi_awaddr;
    int len = int'(m_axi_awlen);
    if (m_axi_awburst != 2'b01)
      violation($sformatf("%s: burst type %0d is not INCR", port, m_axi_awburst));
    if (m_axi_awsize != 3'd6)
      violation($sformatf("%s: size %0d is not 64 bytes", port, m_axi_awsize));
    if (len > 15) violation($sformatf("%s: %0d beats, at most 16 allowed", port, len + 1));
    if (addr[5:0] != 0) violation($sformatf("%s: address %h not beat aligned", port, addr));
    if (addr / PageBytes != (addr + 64 * (longint'(len) + 1) - 1) / PageBytes)
      violation($sformatf("%s: burst at %h crosses 4 KiB", port, addr));
    if (m_axi_awid != 0) violation($sformatf("%s: awid %0d", port, m_axi_awid));
    if (m_axi_awcache != 4'b0011) violation($sformatf("%s: awcache %b", port, m_axi_awcache));
    if (m_axi_awprot != 0) violation($sformatf("%s: awprot %0d", port, m_axi_awprot));
    b.id   = int'(m_axi_awid);
    b.addr = addr;
    b.len  = len;
    b.beat = 0;
    aw_queue.push_back(b);
  endfunction

  function automatic bit in_window(longint unsigned addr);
    foreach (windows[i])
    if (addr >= windows[i].base && addr + 64 <= windows[i].base + windows[i].size) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void retire_write_beats();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      wr_beat_t w = w_queue.pop_front();
      wr_log_t entry;
      longint unsigned addr = aw_queue[0].addr + 64 * longint'(aw_queue[0].beat);
      bit last = aw_queue[0].beat == aw_queue[0].len;
      if (w.strb != '1) violation($sformatf("write port: partial strobes %h at %h", w.strb, addr));
      if (w.last != last)
        violation($sformatf(
                  "write port: WLAST %0d on beat %0d of %0d at %h",
                  w.last,
                  aw_queue[0].beat,
                  aw_queue[0].len + 1,
                  addr
                  ));
      entry.addr = addr;
      entry.cycle = cycle;
      entry.in_window = in_window(addr);
      if (window_check && !entry.in_window)
        violation($sformatf("write port: beat at %h outside every window", addr));
      wr_log.push_back(entry);
      for (int i = 0; i < 64; i++) if (w.strb[i]) write_byte(addr + longint'(i), w.data[i*8+:8]);
      if (last) begin
        wr_resp_t  r;
        wr_burst_t b = aw_queue.pop_front();
        r.id   = b.id;
        r.resp = 2'b00;
        for (int i = 0; i <= b.len; i++) begin
          if (range_kind(b.addr + 64 * i, FaultWriteSlverr) != 0) r.resp = 2'b10;
          else if (range_kind(b.addr + 64 * i, FaultWriteDecerr) != 0 && r.resp == 0)
            r.resp = 2'b11;
        end
        if (r.resp == 0 && chance_ppm(wr_cfg.slverr_ppm)) r.resp = 2'b10;
        else if (r.resp == 0 && chance_ppm(wr_cfg.decerr_ppm)) r.resp = 2'b11;
        if (r.resp != 0)
          log_fault(2, b.addr, r.resp == 2'b10 ? FaultWriteSlverr : FaultWriteDecerr);
        r.ready_cycle = cycle + longint'(pick(wr_cfg.latency_min, wr_cfg.latency_max));
        b_queue.push_back(r);
      end else begin
        aw_queue[0].beat++;
      end
    end
  endfunction

  function automatic void write_byte(longint unsigned addr, logic [7:0] data);
    logic [511:0] beat = read_beat(addr);
    beat[int'(addr[5:0])*8+:8] = data;
    mem[addr>>6] = beat;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_id_q <= '0;
      b_resp_q <= '0;
      aw_wait <= 1'b0;
      w_wait <= 1'b0;
    end else begin
      if (aw_wait && (!m_axi_awvalid || m_axi_awaddr != aw_addr_hold || m_axi_awlen != aw_len_hold))
        violation("write port: AW changed or dropped before AWREADY");
      if (w_wait && (!m_axi_wvalid || m_axi_wdata != w_data_hold || m_axi_wlast != w_last_hold))
        violation("write port: W changed or dropped before WREADY");
      aw_wait <= m_axi_awvalid && !aw_ready_q;
      aw_addr_hold <= m_axi_awaddr;
      aw_len_hold <= m_axi_awlen;
      w_wait <= m_axi_wvalid && !w_ready_q;
      w_data_hold <= m_axi_wdata;
      w_last_hold <= m_axi_wlast;

      if (m_axi_awvalid && aw_ready_q) accept_write_address();
      if (m_axi_wvalid && w_ready_q) begin
        wr_beat_t w;
        w.data = m_axi_wdata;
        w.strb = m_axi_wstrb;
        w.last = m_axi_wlast;
        w_queue.push_back(w);
      end
      retire_write_beats();
      aw_ready_q <= !chance_pct(wr_cfg.awready_stall);
      w_ready_q  <= !chance_pct(wr_cfg.wready_stall);

      if (b_valid_q && m_axi_bready) void'(b_queue.pop_front());
      if ((!b_valid_q || m_axi_bready) && b_queue.size() != 0 &&
          b_queue[0].ready_cycle <= cycle && !chance_pct(
              wr_cfg.bvalid_stall
          )) begin
        b_valid_q <= 1'b1;
        b_id_q <= 6'(b_queue[0].id);
        b_resp_q <= b_queue[0].resp;
      end else if (b_valid_q && m_axi_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

endmodule
