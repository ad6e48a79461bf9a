// Register file with one read and one write port and a registered read.
module apd_rf_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [    Width-1:0] rd_data,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [    Width-1:0] wr_data
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;

  if (Depth * Width <= FlopBitsMax) begin : g_flops

    logic [Width-1:0] words[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        words[wr_addr] <= wr_data;
      end
    end

    // A read of the word written in the same cycle returns the old value, as the macro does
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= words[rd_addr];
      end
    end

  end else if (Depth <= MacroDepth) begin : g_macro

    logic [Columns*MacroWidth-1:0] macro_wdata;
    logic [Columns*MacroWidth-1:0] macro_rdata;
    logic [   MacroAddrWidth-1:0] macro_rd_addr;
    logic [   MacroAddrWidth-1:0] macro_wr_addr;

    assign macro_wdata   = (Columns * MacroWidth)'(wr_data);
    assign macro_rd_addr = MacroAddrWidth'(rd_addr);
    assign macro_wr_addr = MacroAddrWidth'(wr_addr);
    assign rd_data       = macro_rdata[Width-1:0];

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (macro_rd_addr),
          .rdata_out(macro_rdata[column*MacroWidth+:MacroWidth]),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (macro_wr_addr),
          .wdata_in (macro_wdata[column*MacroWidth+:MacroWidth]),
          .wmask_in ('1)
      );
    end

  end else begin : g_unsupported

    $error("apd_rf_1r1w: no macro mapping for this depth");

  end

endmodule
