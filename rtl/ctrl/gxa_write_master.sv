// AXI4 write master for output beats and completion records.
module gxa_write_master
  import gxa_pkg::*;
#(
    parameter int unsigned BufferBeats = 128,  // output beats held before their burst leaves
    parameter int unsigned AddrQueue   = 4,    // closed bursts waiting for AW
    parameter int unsigned Outstanding = 16    // bursts issued and waiting for B
) (
    input logic clk,
    input logic rst_n,

    // AXI4 write master
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,

    // output beats and records
    gxa_out_if.sink    out,
    gxa_record_if.sink record,

    // running job
    input  logic                 job_start,
    input  desc_t                job_desc,
    input  logic  [JobSlotW-1:0] job_slot,
    input  logic                 flush,
    output logic                 writes_done,        // every data beat up to job_last has its B
    output logic                 write_error,        // an error BRESP for the running job
    output logic  [         1:0] write_error_resp,   // the first one
    output logic                 idle,
    output logic  [        31:0] cnt_dropped_writes
);

  localparam int unsigned MaxBurst = 16;
  localparam int unsigned PtrW = $clog2(BufferBeats) + 1;
  localparam int unsigned BeatsW = $clog2(MaxBurst + 1);
  localparam int unsigned PendingW = $clog2(
      BufferBeats + (Outstanding + AddrQueue + 1) * MaxBurst + 1
  );
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StageW = $clog2(StageDepth + 1);

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [BeatsW-1:0]   beats;
    logic [JobSlotW-1:0] slot;
    logic                is_record;
  } burst_t;

  typedef struct packed {
    logic [BeatsW-1:0] beats;
    logic              is_record;
    logic              discard;
  } w_burst_t;

  typedef struct packed {
    logic [BeatsW-1:0]   beats;
    logic [JobSlotW-1:0] slot;
    logic                is_record;
  } b_burst_t;

  // ---------------------------------------------------------------------------
  // RUNNING JOB
  // ---------------------------------------------------------------------------
  logic              job_active;  // from job_start until flush
  logic              drop_job;  // flushed: unsent bursts of the job are dropped
  logic [AxiAddrW:0] buf_start;
  logic [AxiAddrW:0] buf_end;
  logic              job_last_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      drop_job   <= 1'b0;
    end else if (job_start) begin
      job_active <= 1'b1;
      drop_job   <= 1'b0;
    end else if (flush) begin
      job_active <= 1'b0;
      drop_job   <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      buf_start <= {1'b0, job_desc.out_base};
      buf_end   <= {1'b0, job_desc.out_base} + {1'b0, job_desc.out_size};
    end
  end

  // ---------------------------------------------------------------------------
  // INPUT STAGE AND BOUND CHECK
  // ---------------------------------------------------------------------------
  logic                in_valid;
  logic [JobSlotW-1:0] in_slot;
  logic [AxiAddrW-1:0] in_addr;
  logic [AxiDataW-1:0] in_data;
  logic                in_last;
  logic                in_done;
  logic                in_current;
  logic                in_inside;
  logic                in_discard;
  logic                in_drop;
  logic                in_write;

  assign out.ready = !in_valid || in_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (out.ready) begin
      in_valid <= out.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out.valid && out.ready) begin
      in_slot <= out.slot;
      in_addr <= out.addr;
      in_data <= out.data;
      in_last <= out.job_last;
    end
  end

  // A beat must start on a beat boundary and end inside the buffer.
  assign in_current = job_active && !flush && in_slot == job_slot;
  assign in_inside = in_addr[5:0] == '0 && {1'b0, in_addr} >= buf_start &&
      ({1'b0, in_addr} + (AxiAddrW + 1)'(BeatBytes)) <= buf_end;
  assign in_discard = in_valid && !in_current;
  assign in_drop = in_valid && in_current && !in_inside;
  assign in_write = in_valid && in_current && in_inside;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_dropped_writes <= '0;
    end else if (in_drop) begin
      cnt_dropped_writes <= cnt_dropped_writes + 32'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      job_last_seen <= 1'b0;
    end else if (in_valid && in_current && in_last && in_done) begin
      job_last_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // BEAT BUFFER
  // ---------------------------------------------------------------------------
  logic [    PtrW-1:0] wr_ptr;
  logic [    PtrW-1:0] rd_ptr;
  logic [    PtrW-1:0] open_ptr;  // first beat of the open burst
  logic [    PtrW-1:0] buf_count;
  logic                buf_write;
  logic                buf_read;
  logic                buf_skip;
  logic [AxiDataW-1:0] buf_rd_data;

  assign buf_count = wr_ptr - rd_ptr;

  gxa_ram_1r1w #(
      .Depth(BufferBeats),
      .Width(AxiDataW)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (buf_read),
      .rd_addr(rd_ptr[PtrW-2:0]),
      .rd_data(buf_rd_data),
      .wr_en  (buf_write),
      .wr_addr(wr_ptr[PtrW-2:0]),
      .wr_data(in_data)
  );

  // ---------------------------------------------------------------------------
  // BURST BUILDER
  // ---------------------------------------------------------------------------
  // Beats join the open burst while they arrive back to back at the next
  // address. The burst closes in the first cycle without an append, which
  // also covers a full burst, a 4 KiB edge and the job's last beat.
  logic                  open;
  logic   [AxiAddrW-1:0] open_addr;
  logic   [AxiAddrW-1:0] open_next;
  logic   [  BeatsW-1:0] open_beats;
  logic   [JobSlotW-1:0] open_slot;
  logic                  open_can_grow;
  logic                  append;
  logic                  start_burst;
  logic                  close_burst;
  logic                  flush_open;
  logic                  record_take;
  logic                  aq_in_ready;
  logic                  aq_in_valid;
  burst_t                aq_in;

  assign open_can_grow = open && in_addr == open_next && open_beats != BeatsW'(MaxBurst) &&
      in_addr[11:6] != '0;
  assign buf_write = in_write && !record_take && aq_in_ready && (buf_count != PtrW'(BufferBeats));
  assign append = buf_write && open_can_grow;
  assign start_burst = buf_write && !open_can_grow;
  assign flush_open = flush && open;
  assign close_burst = open && !append && !flush_open && !record_take && aq_in_ready;
  assign in_done = in_discard || in_drop || buf_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open   <= 1'b0;
      wr_ptr <= '0;
    end else begin
      if (flush_open) begin
        open   <= 1'b0;
        wr_ptr <= open_ptr;
      end else begin
        if (start_burst) open <= 1'b1;
        else if (close_burst) open <= 1'b0;
        if (buf_write) wr_ptr <= wr_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_burst) begin
      open_addr  <= in_addr;
      open_next  <= in_addr + AxiAddrW'(BeatBytes);
      open_beats <= BeatsW'(1);
      open_slot  <= in_slot;
      open_ptr   <= wr_ptr;
    end else if (append) begin
      open_next  <= open_next + AxiAddrW'(BeatBytes);
      open_beats <= open_beats + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // RECORDS
  // ---------------------------------------------------------------------------
  // The slot of a record is the low bits of its sequence number (record word 1).
  // A record waits until every data beat of that slot has its B response, and
  // a record of the running job also waits for the job's last beat.
  logic                record_held;
  logic [AxiDataW-1:0] record_data;
  logic [JobSlotW-1:0] record_slot;
  logic [PendingW-1:0] pending       [JobSlots];
  logic                b_record_done;

  assign record_slot = record.data[32+:JobSlotW];
  assign record.ready = !record_held && aq_in_ready && pending[record_slot] == '0 &&
      !(open && open_slot == record_slot) &&
      !(job_active && record_slot == job_slot && !job_last_seen);
  assign record_take = record.valid && record.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_held <= 1'b0;
    end else if (record_take) begin
      record_held <= 1'b1;
    end else if (b_record_done) begin
      record_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (record_take) record_data <= record.data;
  end

  // ---------------------------------------------------------------------------
  // ADDRESS QUEUE
  // ---------------------------------------------------------------------------
  logic aq_out_valid;
  logic aq_out_ready;
  burst_t aq_out;
  logic [$clog2(AddrQueue+1)-1:0] aq_count;

  always_comb begin
    aq_in_valid = record_take || close_burst;
    aq_in = '0;
    if (record_take) begin
      aq_in.addr      = record.addr;
      aq_in.beats     = BeatsW'(1);
      aq_in.slot      = record_slot;
      aq_in.is_record = 1'b1;
    end else begin
      aq_in.addr      = open_addr;
      aq_in.beats     = open_beats;
      aq_in.slot      = open_slot;
      aq_in.is_record = 1'b0;
    end
  end

  gxa_fifo #(
      .Width($bits(burst_t)),
      .Depth(AddrQueue)
  ) u_addr_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aq_in_valid),
      .in_ready (aq_in_ready),
      .in_data  (aq_in),
      .out_valid(aq_out_valid),
      .out_ready(aq_out_ready),
      .out_data (aq_out),
      .count    (aq_count)
  );

  // ---------------------------------------------------------------------------
  // AW CHANNEL
  // ---------------------------------------------------------------------------
  // A burst is committed when it enters the AW register. A data burst of a
  // flushed job that is still queued is skipped instead: its beats are read
  // past and never reach the bus.
  logic     aw_pending;
  logic     w_pending;
  logic     b_expected;
  logic     wq_in_ready;
  logic     bq_in_ready;
  logic     aw_load;
  logic     skip;
  w_burst_t wq_in;
  b_burst_t bq_in;

  assign skip = !aq_out.is_record && drop_job && aq_out.slot == job_slot;
  assign aw_load = aq_out_valid && wq_in_ready && (skip || bq_in_ready) &&
      (!aw_pending || m_axi_awready);
  assign aq_out_ready = aw_load;

  // AXI handshake outputs are gated with rst_n, because a registered valid
  // still holds its old value in the first cycle of a synchronous reset.
  assign m_axi_awvalid = rst_n && aw_pending;
  assign m_axi_wvalid = rst_n && w_pending;
  assign m_axi_bready = rst_n && b_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
    end else if (aw_load) begin
      aw_pending <= !skip;
    end else if (m_axi_awready) begin
      aw_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load && !skip) begin
      m_axi_awaddr <= aq_out.addr;
      m_axi_awlen  <= 8'(aq_out.beats - 1'b1);
    end
  end

  assign m_axi_awid      = '0;
  assign m_axi_awsize    = 3'($clog2(BeatBytes));
  assign m_axi_awburst   = BurstIncr;
  assign m_axi_awcache   = 4'b0011;
  assign m_axi_awprot    = '0;

  assign wq_in.beats     = aq_out.beats;
  assign wq_in.is_record = aq_out.is_record;
  assign wq_in.discard   = skip;
  assign bq_in.beats     = aq_out.beats;
  assign bq_in.slot      = aq_out.slot;
  assign bq_in.is_record = aq_out.is_record;

  // ---------------------------------------------------------------------------
  // W CHANNEL
  // ---------------------------------------------------------------------------
  logic                                 wq_out_valid;
  logic                                 wq_out_ready;
  w_burst_t                             wq_out;
  logic     [$clog2(Outstanding+1)-1:0] wq_count;
  logic     [               BeatsW-1:0] w_left;
  logic                                 w_record;
  logic                                 w_discard;
  logic                                 w_step;
  logic                                 w_room;
  logic                                 issued;
  logic                                 issued_record;
  logic                                 issued_last;
  logic                                 stage_in_ready;
  logic     [               StageW-1:0] stage_count;
  logic     [               AxiDataW:0] stage_out;

  gxa_fifo #(
      .Width($bits(w_burst_t)),
      .Depth(Outstanding)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      .in_ready (wq_in_ready),
      .in_data  (wq_in),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data (wq_out),
      .count    (wq_count)
  );

  // One beat a cycle goes into the stage queue, one cycle after its buffer read.
  assign w_room = (32'(stage_count) + 32'(issued)) < StageDepth;
  assign w_step = (w_left != '0) && (w_discard || w_room);
  assign buf_read = w_step && !w_discard && !w_record;
  assign buf_skip = w_step && w_discard;
  assign wq_out_ready = wq_out_valid && ((w_left == '0) || (w_step && w_left == BeatsW'(1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_left        <= '0;
      w_record      <= 1'b0;
      w_discard     <= 1'b0;
      rd_ptr        <= '0;
      issued        <= 1'b0;
      issued_record <= 1'b0;
      issued_last   <= 1'b0;
    end else begin
      if (wq_out_ready) begin
        w_left    <= wq_out.beats;
        w_record  <= wq_out.is_record;
        w_discard <= wq_out.discard;
      end else if (w_step) begin
        w_left <= w_left - 1'b1;
      end
      if (buf_read || buf_skip) rd_ptr <= rd_ptr + 1'b1;
      issued        <= w_step && !w_discard;
      issued_record <= w_record;
      issued_last   <= w_left == BeatsW'(1);
    end
  end

  gxa_fifo #(
      .Width(AxiDataW + 1),
      .Depth(StageDepth)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issued),
      .in_ready (stage_in_ready),
      .in_data  ({issued_last, issued_record ? record_data : buf_rd_data}),
      .out_valid(w_pending),
      .out_ready(m_axi_wready),
      .out_data (stage_out),
      .count    (stage_count)
  );

  assign {m_axi_wlast, m_axi_wdata} = stage_out;
  assign m_axi_wstrb = '1;

  // ---------------------------------------------------------------------------
  // B CHANNEL
  // ---------------------------------------------------------------------------
  logic                                 bq_out_valid;
  b_burst_t                             bq_out;
  logic                                 b_take;
  logic     [$clog2(Outstanding+1)-1:0] bq_count;

  gxa_fifo #(
      .Width($bits(b_burst_t)),
      .Depth(Outstanding)
  ) u_b_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load && !skip),
      .in_ready (bq_in_ready),
      .in_data  (bq_in),
      .out_valid(bq_out_valid),
      .out_ready(b_take),
      .out_data (bq_out),
      .count    (bq_count)
  );

  assign b_expected    = bq_out_valid;
  assign b_take        = m_axi_bvalid && m_axi_bready;
  assign b_record_done = b_take && bq_out.is_record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record.done      <= 1'b0;
      record.done_resp <= RespOkay;
    end else begin
      record.done      <= b_record_done;
      record.done_resp <= m_axi_bresp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      write_error      <= 1'b0;
      write_error_resp <= RespOkay;
    end else if (b_take && !bq_out.is_record && bq_out.slot == job_slot && m_axi_bresp[1] &&
                 !write_error) begin
      write_error      <= 1'b1;
      write_error_resp <= m_axi_bresp;
    end
  end

  // ---------------------------------------------------------------------------
  // PENDING BEATS A SLOT
  // ---------------------------------------------------------------------------
  // Beats accepted into the buffer and not yet acknowledged or dropped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < JobSlots; s++) pending[s] <= '0;
    end else begin
      for (int s = 0; s < JobSlots; s++) begin
        logic [PendingW-1:0] add;
        logic [PendingW-1:0] sub;
        add = PendingW'(buf_write && in_slot == JobSlotW'(s));
        sub = '0;
        if (flush_open && open_slot == JobSlotW'(s)) sub = sub + PendingW'(open_beats);
        if (aw_load && skip && aq_out.slot == JobSlotW'(s)) sub = sub + PendingW'(aq_out.beats);
        if (b_take && !bq_out.is_record && bq_out.slot == JobSlotW'(s)) begin
          sub = sub + PendingW'(bq_out.beats);
        end
        pending[s] <= pending[s] + add - sub;
      end
    end
  end

  assign writes_done = job_last_seen && pending[job_slot] == '0 && !open;
  assign idle = pending[job_slot] == '0 && !(in_valid && in_slot == job_slot);

  // only the output buffer fields of the descriptor are used here
  logic unused_inputs;
  assign unused_inputs = ^{m_axi_bid, aq_count, wq_count, bq_count, stage_in_ready, job_desc};

endmodule
