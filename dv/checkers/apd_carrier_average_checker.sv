// Bound assertions for the averaged Doppler word.
module apd_carrier_average_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       carrier_average_clear,
    input logic       loop_average_load,
    input logic [1:0] step_q
);

  // A step token is only ever the Doppler load of the cycle before, outside a restart
  a_token_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) step_q[0] |-> $past(
      loop_average_load && !carrier_average_clear
  ));

endmodule

bind apd_carrier_average apd_carrier_average_checker u_average_checker (.*);
