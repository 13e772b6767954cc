// One-port RAM with one cycle of read latency, mapped to ASAP7 macros where the shape fits.
module gxa_ram_1rw #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned MacroWidth = 256;
  localparam bit UseMacro = (Depth * Width > 4096) && (Width % MacroWidth == 0) &&
      ((Depth == 64) || (Depth == 256));

`ifdef GXA_ASAP7_MACROS
  if (UseMacro) begin : g_macro
    for (genvar col = 0; col < Width / MacroWidth; col++) begin : g_col
      if (Depth == 64) begin : g_64
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
            .rd_out (rdata[col*MacroWidth+:MacroWidth])
        );
      end else begin : g_256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[col*MacroWidth+:MacroWidth]),
            .rd_out (rdata[col*MacroWidth+:MacroWidth])
        );
      end
    end
  end else begin : g_model
`else
  if (1) begin : g_model
`endif
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end
  end

endmodule
