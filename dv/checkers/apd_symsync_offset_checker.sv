// Bound assertions for the rate offset of the symbol timing NCO.
module apd_symsync_offset_checker (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 timing_run,
    input logic                                 dttl_run,
    input logic                                 coast,
    input logic                                 full_entry,
    input logic                                 scan_step,
    input logic signed [apd_symsync_pkg::PhaseWidth-1:0] loop_offset
);

  // The NCO runs at the programmed rate from the cycle after a loop stops, restarts or scans
  a_offset_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      (full_entry || scan_step || !(timing_run || dttl_run || coast)) |=> (loop_offset == '0));

endmodule

bind apd_symsync apd_symsync_offset_checker u_offset_checker (.*);
