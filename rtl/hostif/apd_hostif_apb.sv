// APB4 slave front end with registered read data and one write strobe per access.
module apd_hostif_apb
  import apd_pkg::*;
  import apd_hostif_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // APB4
    input logic [ApbAddrWidth-1:0] apb_paddr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [ApbDataWidth-1:0] apb_pwdata,
    input logic [ApbStrbWidth-1:0] apb_pstrb,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    // REGISTER SIDE
    input logic [RegWidth-1:0] regs_apb_rdata,  // register at apb_paddr, this cycle
    input logic regs_apb_mapped,
    input logic regs_apb_read_only,
    output logic apb_regs_write,
    output logic [ApbAddrWidth-1:0] apb_regs_addr,  // word aligned
    output logic [RegWidth-1:0] apb_regs_merged,  // old value with the strobed lanes replaced
    output logic [RegWidth-1:0] apb_regs_bits  // written lanes only, others zero
);

  logic                access_ready_q;
  logic                access_done;
  logic                capture;
  logic                error_d;
  logic                error_q;
  logic [RegWidth-1:0] rdata_q;
  logic [RegWidth-1:0] strobe_mask;

  logic                unused_byte_offset;
  assign unused_byte_offset = ^apb_paddr[1:0];

  // ACCESS PHASE
  // The port stalls until the first clock edge after reset, so nothing is accepted in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_ready_q <= 1'b0;
    end else if (!access_ready_q) begin
      access_ready_q <= 1'b1;
    end
  end

  assign access_done = apb_psel & apb_penable & access_ready_q;
  assign capture     = apb_psel & ~access_done;

  // READ DATA AND ERROR
  // Both are taken in the setup phase (or a wait cycle) and held for the access phase.
  assign error_d     = ~regs_apb_mapped | (apb_pwrite & regs_apb_read_only);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
      error_q <= 1'b0;
    end else if (capture) begin
      rdata_q <= (apb_pwrite | error_d) ? '0 : regs_apb_rdata;
      error_q <= error_d;
    end
  end

  assign apb_prdata  = rdata_q;
  assign apb_pready  = access_done;
  assign apb_pslverr = access_done & error_q;

  // WRITE
  always_comb begin
    for (int lane = 0; lane < ApbStrbWidth; lane++) begin
      strobe_mask[8*lane+:8] = {8{apb_pstrb[lane]}};
    end
  end

  assign apb_regs_write  = access_done & apb_pwrite & ~error_q;
  assign apb_regs_addr   = {apb_paddr[ApbAddrWidth-1:2], 2'b00};
  assign apb_regs_bits   = apb_pwdata & strobe_mask;
  assign apb_regs_merged = (regs_apb_rdata & ~strobe_mask) | apb_regs_bits;

endmodule
