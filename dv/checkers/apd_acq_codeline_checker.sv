// Bound assertions of the acquisition code line.
module apd_acq_codeline_checker (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic load,
    input logic capture
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SNAPSHOT TIMING
  // Every group runs the same controls, so group 0 stands for all of them.
  a_reload_after_capture :
  assert property (valid && load |-> !capture)
  else $error("code line reloaded from the snapshot in the cycle that writes it");

endmodule

bind apd_acq_codeline apd_acq_codeline_checker u_codeline_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (g_group[0].replay_p2_q.ctrl.valid),
    .load   (g_group[0].load),
    .capture(g_group[0].capture_q)
);
