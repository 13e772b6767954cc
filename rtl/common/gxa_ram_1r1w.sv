// RAM with one read and one write port and one cycle of read latency, mapped to ASAP7 register files where the shape fits.
module gxa_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data
);

  // The 64-row register file is used, not fakeregfile_128x64, whose M4
  // supply stripes end 24 nm from its pins, under the M4 end-of-line spacing,
  // so the router could not reach a third of its pins cleanly.
  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroWidth = 64;
  // A depth below one macro uses the lower rows of a single macro.
  localparam bit UseMacro = (Depth * Width > 4096) && (Width % MacroWidth == 0) &&
      ((Depth % MacroDepth == 0) || (Depth < MacroDepth));

  // A read of the address being written returns the old contents.
`ifdef GXA_ASAP7_MACROS
  if (UseMacro) begin : g_macro
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    logic [Rows-1:0][Width-1:0] bank_data;
    logic [MacroAddrW-1:0] rd_row_addr;
    logic [MacroAddrW-1:0] wr_row_addr;

    assign rd_row_addr = MacroAddrW'(rd_addr);
    assign wr_row_addr = MacroAddrW'(wr_addr);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic rd_here;
      logic wr_here;

      if (Rows > 1) begin : g_select
        assign rd_here = (rd_addr >> MacroAddrW) == row;
        assign wr_here = (wr_addr >> MacroAddrW) == row;
      end else begin : g_single
        assign rd_here = 1'b1;
        assign wr_here = 1'b1;
      end

      for (genvar col = 0; col < Width / MacroWidth; col++) begin : g_col
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en && rd_here),
            .raddr_in (rd_row_addr),
            .rdata_out(bank_data[row][col*MacroWidth+:MacroWidth]),
            .wen_in   (wr_en && wr_here),
            .waddr_in (wr_row_addr),
            .wdata_in (wr_data[col*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end
    end

    if (Rows > 1) begin : g_bank_select
      localparam int unsigned BankW = $clog2(Rows);
      logic [BankW-1:0] rd_bank_q;

      always_ff @(posedge clk) begin
        if (rd_en) rd_bank_q <= BankW'(rd_addr >> MacroAddrW);
      end

      assign rd_data = bank_data[rd_bank_q];
    end else begin : g_one_bank
      assign rd_data = bank_data[0];
    end
  end else begin : g_model
`else
  if (1) begin : g_model
`endif
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end
  end

endmodule
