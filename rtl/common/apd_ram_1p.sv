// One-port RAM with registered read on ASAP7 one-port macros.
module apd_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 8,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  // MACRO SHAPES
  localparam int unsigned ShallowDepth = 64;
  localparam int unsigned ShallowWidth = 21;
  localparam int unsigned DeepDepth = 256;
  localparam int unsigned DeepWidth = 32;
  localparam bit Shallow = (Depth <= ShallowDepth);
  localparam int unsigned MacroDepth = Shallow ? ShallowDepth : DeepDepth;
  localparam int unsigned MacroWidth = Shallow ? ShallowWidth : DeepWidth;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;

  logic [Columns*MacroWidth-1:0] macro_wdata;
  // Columns past the word width are written with zeros and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Columns*MacroWidth-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    MacroAddrWidth-1:0] macro_addr;

  assign macro_wdata = (Columns * MacroWidth)'(wdata);
  assign macro_addr  = MacroAddrWidth'(addr);
  assign rdata       = macro_rdata[Width-1:0];

  if (Depth > DeepDepth) begin : g_unsupported

    $error("apd_ram_1p: no macro mapping for this depth");

  end else if (Shallow) begin : g_shallow

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeram7_64x21 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
          .rd_out (macro_rdata[column*MacroWidth+:MacroWidth])
      );
    end

  end else begin : g_deep

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(macro_addr),
          .wd_in  (macro_wdata[column*MacroWidth+:MacroWidth]),
          .rd_out (macro_rdata[column*MacroWidth+:MacroWidth])
      );
    end

  end

endmodule
