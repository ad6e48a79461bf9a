// Passes every access of a bound register file to the testbench.
module apd_acq_rf_monitor #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk,
    input logic                 rd_en,
    input logic [AddrWidth-1:0] rd_addr,
    input logic                 wr_en,
    input logic [AddrWidth-1:0] wr_addr,
    input logic [    Width-1:0] wr_data
);

  import "DPI-C" function void apd_acq_rf_access(
    input string           path,
    input int              rd_en,
    input int              rd_addr,
    input int              wr_en,
    input int              wr_addr,
    input longint unsigned wr_data
  );

  localparam int unsigned PassWidth = (Width < 64) ? Width : 64;

  string        path;
  logic  [63:0] data_low;

  initial path = $sformatf("%m");

  // Only the low 64 bits are passed on, which covers the cell macros
  always_comb begin
    data_low = '0;
    data_low[PassWidth-1:0] = wr_data[PassWidth-1:0];
  end

  always_ff @(posedge clk) begin
    if (rd_en || wr_en)
      apd_acq_rf_access(path, int'(rd_en), int'(rd_addr), int'(wr_en), int'(wr_addr), data_low);
  end

endmodule

bind apd_rf_1r1w apd_acq_rf_monitor #(
    .Depth(Depth),
    .Width(Width)
) u_acq_rf_monitor (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);
