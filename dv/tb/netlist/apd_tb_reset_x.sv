// Gate-level reset check of the synthesized top, started from unknown flop and memory values.
`timescale 1ns / 10ps
module apd_tb_reset_x;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 64;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic signed [11:0] adc_sample = '0;
  logic        [ 7:0] vga_gain;
  logic        [11:0] apb_paddr = '0;
  logic               apb_psel = 1'b0;
  logic               apb_penable = 1'b0;
  logic               apb_pwrite = 1'b0;
  logic        [31:0] apb_pwdata = '0;
  logic        [ 3:0] apb_pstrb = '0;
  logic        [ 2:0] apb_pprot = '0;
  logic        [31:0] apb_prdata;
  logic               apb_pready;
  logic               apb_pslverr;
  logic               axis_tvalid;
  logic               axis_tready = 1'b1;
  logic        [ 7:0] axis_tdata;
  logic               irq;
  logic               tick = 1'b0;

  int                 unknown_cycles = 0;
  int                 data_unknown_cycles = 0;

  apd_top u_top (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_sample (adc_sample),
      .vga_gain   (vga_gain),
      .apb_paddr  (apb_paddr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .axis_tvalid(axis_tvalid),
      .axis_tready(axis_tready),
      .axis_tdata (axis_tdata),
      .irq        (irq),
      .tick       (tick)
  );

  always #1.5 clk = ~clk;

  // OUTPUT CHECK
  // The outputs are packed into variables first, because Icarus 13 reports $isunknown of a
  // concatenation as unknown even when every bit is known.
  task automatic sample(input string phase, input int cycle);
    logic [11:0] control;
    logic [39:0] data;
    control = {vga_gain, apb_pready, apb_pslverr, axis_tvalid, irq};
    data    = {apb_prdata, axis_tdata};
    if ($isunknown(control)) begin
      unknown_cycles++;
      if (unknown_cycles <= 4) begin
        $display("%s cycle %0d: vga_gain %b apb_pready %b apb_pslverr %b axis_tvalid %b irq %b", phase,
                 cycle, vga_gain, apb_pready, apb_pslverr, axis_tvalid, irq);
      end
    end
    if ($isunknown(data)) begin
      data_unknown_cycles++;
      if (data_unknown_cycles <= 2) begin
        $display("%s cycle %0d: apb_prdata %b axis_tdata %b", phase, cycle, apb_prdata, axis_tdata);
      end
    end
  endtask

  initial begin
    // RESET
    // The first cycles are not checked, because the two-flop synchronizers need them to assert
    // the internal resets from their unknown start.
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      if (cycle >= 4) sample("reset", cycle);
    end
    rst_n = 1'b1;

    // AFTER RELEASE
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      sample("run", cycle);
    end

    $display("control outputs unknown in %0d of %0d checked cycles", unknown_cycles,
             ResetCycles - 4 + CheckCycles);
    $display("apb_prdata or axis_tdata unknown in %0d cycles", data_unknown_cycles);
    if (unknown_cycles == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
