// AXI4-Lite register file of the engine.
module gxa_csr
  import gxa_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [          3:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // configuration
    output logic        ctrl_enable,
    output logic        enable_set,      // ENABLE went from 0 to 1
    output logic [63:0] job_base,
    output logic [ 4:0] job_size,        // log2 of the entry count
    output logic [15:0] job_tail,
    output logic [63:0] cpl_base,
    output logic [ 4:0] cpl_size,
    output logic [15:0] cpl_head,
    output logic [31:0] timeout_cycles,
    output logic        abort_valid,
    output logic [31:0] abort_seq,
    output logic [ 1:0] irq_enable,
    output logic [ 1:0] irq_clear,

    // status
    input logic        busy,
    input logic        abort_hit,
    input logic        cpl_full,
    input logic [15:0] job_head,
    input logic [15:0] cpl_tail,
    input logic [31:0] cur_seq,
    input logic [31:0] next_seq,
    input logic [ 1:0] irq_status,
    input logic [31:0] cnt_jobs,
    input logic [31:0] cnt_errors,
    input logic [31:0] cnt_dropped_writes,
    input logic [ 1:0] stray_beat           // one a read port
);

  localparam int unsigned WordW = AxilAddrW - 2;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[b*8+:8] = strobe[b] ? data[b*8+:8] : old_value[b*8+:8];
    end
    return merged;
  endfunction

  function automatic logic [4:0] clamp_size(logic [31:0] value);
    if (value[4:0] < 5'(RingSizeMinLog2) && value[31:5] == '0) return 5'(RingSizeMinLog2);
    if (value[4:0] > 5'(RingSizeMaxLog2) || value[31:5] != '0) return 5'(RingSizeMaxLog2);
    return value[4:0];
  endfunction

  function automatic logic [15:0] ring_mask(logic [4:0] size);
    return 16'((17'd1 << size) - 17'd1);
  endfunction

  // ---------------------------------------------------------------------------
  // HANDSHAKE STATE
  // ---------------------------------------------------------------------------
  // Handshake outputs are gated with rst_n, because a registered valid still
  // holds its old value in the first cycle of a synchronous reset.
  logic                 live;
  logic                 b_pending;
  logic                 r_pending;
  logic                 aw_held;
  logic [    WordW-1:0] aw_word;
  logic [    WordW-1:0] ar_word;
  logic                 w_held;
  logic [AxilDataW-1:0] w_data_q;
  logic [          3:0] w_strb_q;
  logic                 write_go;

  assign s_axil_awready = rst_n && live && !aw_held;
  assign s_axil_wready  = rst_n && live && !w_held;
  assign s_axil_arready = rst_n && live && !r_pending;
  assign s_axil_bvalid  = rst_n && b_pending;
  assign s_axil_rvalid  = rst_n && r_pending;
  assign write_go       = aw_held && w_held && !b_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live    <= 1'b0;
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      live <= 1'b1;
      if (s_axil_awvalid && s_axil_awready) aw_held <= 1'b1;
      else if (write_go) aw_held <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_held <= 1'b1;
      else if (write_go) w_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_word <= s_axil_awaddr[AxilAddrW-1:2];
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE DECODE
  // ---------------------------------------------------------------------------
  logic        write_ok;
  logic        write_apply;
  logic [31:0] ctrl_word;
  logic [31:0] wr_merged;
  logic [31:0] wr_current;

  assign ctrl_word = {31'b0, ctrl_enable};

  // current contents of the addressed register, for the byte merge
  always_comb begin
    unique case (aw_word)
      RegCtrl[AxilAddrW-1:2]:      wr_current = ctrl_word;
      RegJobBaseLo[AxilAddrW-1:2]: wr_current = job_base[31:0];
      RegJobBaseHi[AxilAddrW-1:2]: wr_current = job_base[63:32];
      RegJobSize[AxilAddrW-1:2]:   wr_current = {27'b0, job_size};
      RegJobTail[AxilAddrW-1:2]:   wr_current = {16'b0, job_tail};
      RegCplBaseLo[AxilAddrW-1:2]: wr_current = cpl_base[31:0];
      RegCplBaseHi[AxilAddrW-1:2]: wr_current = cpl_base[63:32];
      RegCplSize[AxilAddrW-1:2]:   wr_current = {27'b0, cpl_size};
      RegCplHead[AxilAddrW-1:2]:   wr_current = {16'b0, cpl_head};
      RegTimeout[AxilAddrW-1:2]:   wr_current = timeout_cycles;
      RegAbort[AxilAddrW-1:2]:     wr_current = abort_seq;
      RegIrqEnable[AxilAddrW-1:2]: wr_current = {30'b0, irq_enable};
      default:                     wr_current = '0;
    endcase
  end

  assign wr_merged = merge_bytes(wr_current, w_data_q, w_strb_q);

  // writable and not refused
  always_comb begin
    unique case (aw_word)
      RegCtrl[AxilAddrW-1:2], RegJobTail[AxilAddrW-1:2], RegCplHead[AxilAddrW-1:2], RegTimeout[AxilAddrW-1:2], RegAbort[AxilAddrW-1:2],
      RegIrqStatus[AxilAddrW-1:2], RegIrqEnable[AxilAddrW-1:2]:
      write_ok = 1'b1;
      RegJobBaseLo[AxilAddrW-1:2], RegJobBaseHi[AxilAddrW-1:2], RegJobSize[AxilAddrW-1:2], RegCplBaseLo[AxilAddrW-1:2],
      RegCplBaseHi[AxilAddrW-1:2], RegCplSize[AxilAddrW-1:2]:
      write_ok = !ctrl_enable;
      default: write_ok = 1'b0;
    endcase
  end

  assign write_apply = write_go && write_ok;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable    <= 1'b0;
      enable_set     <= 1'b0;
      job_base       <= '0;
      job_size       <= 5'(RingSizeMinLog2);
      job_tail       <= '0;
      cpl_base       <= '0;
      cpl_size       <= 5'(RingSizeMinLog2);
      cpl_head       <= '0;
      timeout_cycles <= TimeoutReset;
      abort_valid    <= 1'b0;
      abort_seq      <= '0;
      irq_enable     <= '0;
      irq_clear      <= '0;
    end else begin
      enable_set  <= 1'b0;
      abort_valid <= 1'b0;
      irq_clear   <= '0;
      if (write_apply) begin
        unique case (aw_word)
          RegCtrl[AxilAddrW-1:2]: begin
            ctrl_enable <= wr_merged[0];
            enable_set  <= wr_merged[0] && !ctrl_enable;
          end
          RegJobBaseLo[AxilAddrW-1:2]: job_base[31:0] <= {wr_merged[31:7], 7'b0};
          RegJobBaseHi[AxilAddrW-1:2]: job_base[63:32] <= wr_merged;
          RegJobSize[AxilAddrW-1:2]: job_size <= clamp_size(wr_merged);
          RegJobTail[AxilAddrW-1:2]: job_tail <= wr_merged[15:0] & ring_mask(job_size);
          RegCplBaseLo[AxilAddrW-1:2]: cpl_base[31:0] <= {wr_merged[31:6], 6'b0};
          RegCplBaseHi[AxilAddrW-1:2]: cpl_base[63:32] <= wr_merged;
          RegCplSize[AxilAddrW-1:2]: cpl_size <= clamp_size(wr_merged);
          RegCplHead[AxilAddrW-1:2]: cpl_head <= wr_merged[15:0] & ring_mask(cpl_size);
          RegTimeout[AxilAddrW-1:2]: timeout_cycles <= wr_merged;
          RegAbort[AxilAddrW-1:2]: begin
            abort_seq   <= wr_merged;
            abort_valid <= 1'b1;
          end
          RegIrqStatus[AxilAddrW-1:2]: irq_clear <= w_data_q[1:0] & {2{w_strb_q[0]}};
          RegIrqEnable[AxilAddrW-1:2]: irq_enable <= wr_merged[1:0];
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WRITE RESPONSE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_pending    <= 1'b0;
      s_axil_bresp <= RespOkay;
    end else begin
      if (write_go) begin
        b_pending    <= 1'b1;
        s_axil_bresp <= write_ok ? RespOkay : RespSlverr;
      end else if (s_axil_bready) begin
        b_pending <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STRAY BEAT COUNTER
  // ---------------------------------------------------------------------------
  logic [31:0] cnt_stray_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_stray_beats <= '0;
    end else begin
      cnt_stray_beats <= cnt_stray_beats + 32'(stray_beat[0]) + 32'(stray_beat[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // READ
  // ---------------------------------------------------------------------------
  logic [31:0] rd_value;

  assign ar_word = s_axil_araddr[AxilAddrW-1:2];
  logic rd_mapped;

  always_comb begin
    rd_mapped = 1'b1;
    unique case (ar_word)
      RegId[AxilAddrW-1:2]:               rd_value = IdValue;
      RegVersion[AxilAddrW-1:2]:          rd_value = VersionValue;
      RegCtrl[AxilAddrW-1:2]:             rd_value = ctrl_word;
      RegStatus[AxilAddrW-1:2]:           rd_value = {29'b0, cpl_full, abort_hit, busy};
      RegJobBaseLo[AxilAddrW-1:2]:        rd_value = job_base[31:0];
      RegJobBaseHi[AxilAddrW-1:2]:        rd_value = job_base[63:32];
      RegJobSize[AxilAddrW-1:2]:          rd_value = {27'b0, job_size};
      RegJobHead[AxilAddrW-1:2]:          rd_value = {16'b0, job_head};
      RegJobTail[AxilAddrW-1:2]:          rd_value = {16'b0, job_tail};
      RegCplBaseLo[AxilAddrW-1:2]:        rd_value = cpl_base[31:0];
      RegCplBaseHi[AxilAddrW-1:2]:        rd_value = cpl_base[63:32];
      RegCplSize[AxilAddrW-1:2]:          rd_value = {27'b0, cpl_size};
      RegCplHead[AxilAddrW-1:2]:          rd_value = {16'b0, cpl_head};
      RegCplTail[AxilAddrW-1:2]:          rd_value = {16'b0, cpl_tail};
      RegTimeout[AxilAddrW-1:2]:          rd_value = timeout_cycles;
      RegAbort[AxilAddrW-1:2]:            rd_value = '0;
      RegCurSeq[AxilAddrW-1:2]:           rd_value = cur_seq;
      RegNextSeq[AxilAddrW-1:2]:          rd_value = next_seq;
      RegIrqStatus[AxilAddrW-1:2]:        rd_value = {30'b0, irq_status};
      RegIrqEnable[AxilAddrW-1:2]:        rd_value = {30'b0, irq_enable};
      RegCntJobs[AxilAddrW-1:2]:          rd_value = cnt_jobs;
      RegCntErrors[AxilAddrW-1:2]:        rd_value = cnt_errors;
      RegCntStrayBeats[AxilAddrW-1:2]:    rd_value = cnt_stray_beats;
      RegCntDroppedWrites[AxilAddrW-1:2]: rd_value = cnt_dropped_writes;
      default: begin
        rd_value  = '0;
        rd_mapped = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_pending    <= 1'b0;
      s_axil_rdata <= '0;
      s_axil_rresp <= RespOkay;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        r_pending    <= 1'b1;
        s_axil_rdata <= rd_value;
        s_axil_rresp <= rd_mapped ? RespOkay : RespSlverr;
      end else if (s_axil_rready) begin
        r_pending <= 1'b0;
      end
    end
  end

  // prot and the byte address bits carry nothing this block uses
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

endmodule
