// One-port RAM with registered read, flops up to 4096 bits and ASAP7 macros above.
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

  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 32;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;

  if (Depth * Width <= FlopBitsMax) begin : g_flops

    logic [Width-1:0] words[Depth];

    always_ff @(posedge clk) begin
      if (en && we) begin
        words[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= words[addr];
      end
    end

  end else if (Depth <= MacroDepth) begin : g_macro

    logic [Columns*MacroWidth-1:0] macro_wdata;
    logic [Columns*MacroWidth-1:0] macro_rdata;
    logic [   MacroAddrWidth-1:0] macro_addr;

    assign macro_wdata = (Columns * MacroWidth)'(wdata);
    assign macro_addr  = MacroAddrWidth'(addr);
    assign rdata       = macro_rdata[Width-1:0];

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeram7_256x32 u_macro (
          .clk   (clk),
          .ce_in (en),
          .we_in (we),
          .addr_in(macro_addr),
          .wd_in (macro_wdata[column*MacroWidth+:MacroWidth]),
          .rd_out(macro_rdata[column*MacroWidth+:MacroWidth])
      );
    end

  end else begin : g_unsupported

    $error("apd_ram_1p: no macro mapping for this depth");

  end

endmodule
