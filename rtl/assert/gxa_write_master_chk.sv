// AXI4 write rules of the write master, bound into gxa_write_master.
module gxa_write_master_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [511:0] m_axi_wdata,
    input logic         m_axi_wlast,
    input logic         m_axi_bready,
    input logic         stage_in_ready,
    input logic         issued
);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("AXI handshake output high during reset");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("AW dropped or changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W dropped or changed before WREADY");

  a_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < 8'd16 && m_axi_awaddr[5:0] == '0 &&
                        {1'b0, m_axi_awaddr[11:6]} + {1'b0, m_axi_awlen[5:0]} < 7'd64)
  else $error("burst longer than 16 beats, unaligned or across 4 KiB");

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) issued |-> stage_in_ready)
  else $error("W stage queue overflow");

endmodule

bind gxa_write_master gxa_write_master_chk u_write_master_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bready  (m_axi_bready),
    .stage_in_ready(stage_in_ready),
    .issued        (issued)
);
