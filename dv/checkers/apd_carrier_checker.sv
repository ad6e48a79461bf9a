// Bound assertions for carrier recovery.
module apd_carrier_checker
  import apd_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input replica_t                       codegen_carrier_replica,
    input sup_ctrl_t                      supervisor_carrier_ctrl,
    input reacq_t                         supervisor_carrier_reacq,
    input logic signed [DopplerWidth-1:0] carrier_chain_doppler,
    input prompt_t                        carrier_chain_prompt,
    input logic                           carrier_supervisor_prelock,
    input logic                           carrier_supervisor_lock,
    input logic                           carrier_supervisor_settled,
    input logic                           hsym_take,
    input logic                           loop_carrier_busy,
    input logic                           loop_carrier_doppler_load,
    input logic                           loop_carrier_sweep_step,
    input logic                           loop_lockdet_valid,
    input logic                           lockdet_carrier_busy
);

  // The unit acts on the receive state of the previous cycle
  rx_state_e state;
  logic      fast;
  logic      below_sweep;
  logic      sample_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RxIdle;
      fast  <= 1'b0;
    end else begin
      state <= supervisor_carrier_ctrl.state;
      fast  <= supervisor_carrier_ctrl.fast_reacq;
    end
  end

  assign below_sweep = state < RxCarrierSweep;
  assign sample_taken = codegen_carrier_replica.valid && !codegen_carrier_replica.slewing
                      && state >= RxCodePullin;

  // SWEEP
  sweep_after_pn_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_carrier_sweep_step |-> state == RxCarrierSweep);

  sweep_held_in_fast_pass :
  assert property (@(posedge clk) disable iff (!rst_n) loop_carrier_sweep_step |-> !fast);

  sweep_stopped_by_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_carrier_sweep_step |-> !carrier_supervisor_prelock && !carrier_supervisor_lock);

  // DOPPLER WORD
  doppler_changes_at_update :
  assert property (@(posedge clk) disable iff (!rst_n) carrier_chain_doppler != $past(
      carrier_chain_doppler
  ) |-> $past(
      loop_carrier_doppler_load
  ) || $past(
      below_sweep
  ));

  doppler_zero_below_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      below_sweep && !fast
  ) |-> carrier_chain_doppler == '0);

  doppler_stored_in_fast_pass :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      below_sweep && fast
  ) |-> carrier_chain_doppler == $past(
      supervisor_carrier_reacq.doppler
  ));

  sweep_step_with_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_carrier_sweep_step |-> ##1 loop_carrier_doppler_load);

  // PROMPT TIMING
  prompt_follows_replica :
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_taken |-> ##2 carrier_chain_prompt.valid);

  prompt_has_replica :
  assert property (@(posedge clk) disable iff (!rst_n) carrier_chain_prompt.valid |-> $past(
      sample_taken, 2
  ));

  prompt_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    carrier_chain_prompt.valid |=> !carrier_chain_prompt.valid);

  // UPDATE OVERRUN
  update_done_before_hsym :
  assert property (@(posedge clk) disable iff (!rst_n) hsym_take |=> !loop_carrier_busy);

  dump_done_before_product :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_lockdet_valid |-> !lockdet_carrier_busy);

  // LOCK FLAGS
  lock_implies_prelock :
  assert property (@(posedge clk) disable iff (!rst_n)
    carrier_supervisor_lock |-> carrier_supervisor_prelock);

  settled_implies_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    carrier_supervisor_settled |-> carrier_supervisor_lock);

  flags_clear_below_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      below_sweep
  ) |-> !carrier_supervisor_prelock && !carrier_supervisor_lock && !carrier_supervisor_settled);

  settled_only_in_track :
  assert property (@(posedge clk) disable iff (!rst_n) carrier_supervisor_settled |-> $past(
      state >= RxCarrierTrack
  ));

  // COVER
  c_prelock :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(carrier_supervisor_prelock));

  c_lock :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(carrier_supervisor_lock));

  c_prelock_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(
      carrier_supervisor_prelock
  ) && !carrier_supervisor_lock);

  c_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(carrier_supervisor_lock));

  c_settled :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(carrier_supervisor_settled));

  c_sweep_step :
  cover property (@(posedge clk) disable iff (!rst_n) loop_carrier_sweep_step);

  c_fast_pass_held :
  cover property (@(posedge clk) disable iff (!rst_n) below_sweep && fast);

endmodule

bind apd_carrier apd_carrier_checker u_carrier_checker (.*);
