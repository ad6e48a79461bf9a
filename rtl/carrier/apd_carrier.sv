// Carrier recovery: prompt despreader, Costas loop, sweep and lock detector.
module apd_carrier
  import apd_pkg::*;
  import apd_carrier_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  replica_t                           codegen_carrier_replica,
    input  hsym_t                              symsync_carrier_hsym,
    input  carrier_cfg_t                       hostif_carrier_cfg,
    input  sup_ctrl_t                          supervisor_carrier_ctrl,
    input  reacq_t                             supervisor_carrier_reacq,
    output logic signed     [DopplerWidth-1:0] carrier_chain_doppler,
    output prompt_t                            carrier_chain_prompt,
    output logic                               carrier_supervisor_prelock,
    output logic                               carrier_supervisor_lock,
    output logic                               carrier_supervisor_settled,
    output carrier_status_t                    carrier_hostif_status
);

  // MODE
  // Register the decoded mode to cut the fanout of the state into some 800
  // flops. The unit then follows the receive state one cycle late, except for
  // the lock flags, which restart from the state itself.
  rx_state_e     state;
  carrier_mode_t mode_next;
  carrier_mode_t mode_q;

  assign state = supervisor_carrier_ctrl.state;

  always_comb begin
    mode_next.arms_on     = state >= RxCodePullin;
    mode_next.loop_on     = state >= RxCarrierSweep;
    mode_next.sweep_state = state == RxCarrierSweep;
    mode_next.verify_on   = state >= RxCarrierVerify;
    mode_next.track_on    = state >= RxCarrierTrack;
    mode_next.sweep_entry = supervisor_carrier_ctrl.entry && state == RxCarrierSweep;
    mode_next.fast        = supervisor_carrier_ctrl.fast_reacq;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= '0;
    end else begin
      mode_q <= mode_next;
    end
  end

  logic flag_restart;

  assign flag_restart = ~mode_next.loop_on | mode_next.sweep_entry;

  // CONFIGURATION AT THE HALF-SYMBOL
  logic         hsym_take;
  carrier_cfg_t cfg_q;
  loop_cfg_t    loop_cfg;
  lockdet_cfg_t lockdet_cfg;

  assign hsym_take = symsync_carrier_hsym.valid & mode_q.arms_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else if (hsym_take) begin
      cfg_q <= hostif_carrier_cfg;
    end
  end

  always_comb begin
    loop_cfg.sweep_low         = cfg_q.sweep_low;
    loop_cfg.sweep_high        = cfg_q.sweep_high;
    loop_cfg.sweep_step        = cfg_q.sweep_step;
    loop_cfg.pull_k1           = cfg_q.pull_k1;
    loop_cfg.pull_k1_shift     = cfg_q.pull_k1_shift;
    loop_cfg.pull_k2           = cfg_q.pull_k2;
    loop_cfg.pull_k2_shift     = cfg_q.pull_k2_shift;
    loop_cfg.track_k1          = cfg_q.track_k1;
    loop_cfg.track_k1_shift    = cfg_q.track_k1_shift;
    loop_cfg.track_k2          = cfg_q.track_k2;
    loop_cfg.track_k2_shift    = cfg_q.track_k2_shift;
    loop_cfg.track_k3          = cfg_q.track_k3;
    loop_cfg.track_k3_shift    = cfg_q.track_k3_shift;
    loop_cfg.arm_shift         = cfg_q.arm_shift;
    loop_cfg.arm_ref           = cfg_q.arm_ref;
    loop_cfg.coh_ref           = cfg_q.coh_ref;
    loop_cfg.agc_fast_shift    = cfg_q.agc_fast_shift;
    loop_cfg.agc_slow_shift    = cfg_q.agc_slow_shift;

    lockdet_cfg.prelock_len    = cfg_q.prelock_len;
    lockdet_cfg.verify_len     = cfg_q.verify_len;
    lockdet_cfg.prelock_frac   = cfg_q.prelock_frac;
    lockdet_cfg.lock_frac      = cfg_q.lock_frac;
    lockdet_cfg.falselock_frac = cfg_q.falselock_frac;
    lockdet_cfg.skip_len       = cfg_q.skip_len;
    lockdet_cfg.settle_len     = cfg_q.settle_len;
  end

  // DESPREADER AND ARMS
  arm_dump_t despread_loop_dump;

  apd_carrier_despread u_despread (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .replica_despread_valid  (codegen_carrier_replica.valid & ~codegen_carrier_replica.slewing),
      .replica_despread_sample (codegen_carrier_replica.sample),
      .replica_despread_shaped (codegen_carrier_replica.shaped),
      .hsym_despread_valid     (symsync_carrier_hsym.valid),
      .carrier_despread_arms_on(mode_q.arms_on),
      .carrier_chain_prompt    (carrier_chain_prompt),
      .despread_loop_dump      (despread_loop_dump)
  );

  // LOOP
  arm_power_t                     loop_lockdet_power;
  logic       [GainHighWidth-1:0] loop_carrier_gain;
  logic                           loop_carrier_busy;
  logic                           loop_carrier_doppler_load;
  logic                           loop_carrier_sweep_step;
  logic                           lockdet_loop_skip;
  logic                           lockdet_loop_clear;

  apd_carrier_loop u_loop (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .despread_loop_dump       (despread_loop_dump),
      .carrier_loop_cfg         (loop_cfg),
      .carrier_loop_on          (mode_q.loop_on),
      .carrier_loop_sweep_state (mode_q.sweep_state),
      .carrier_loop_verify_on   (mode_q.verify_on),
      .carrier_loop_track_on    (mode_q.track_on),
      .carrier_loop_sweep_entry (mode_q.sweep_entry),
      .carrier_loop_fast        (mode_q.fast),
      .carrier_loop_stored      (supervisor_carrier_reacq.doppler),
      .lockdet_loop_prelock     (carrier_supervisor_prelock),
      .lockdet_loop_lock        (carrier_supervisor_lock),
      .lockdet_loop_settled     (carrier_supervisor_settled),
      .lockdet_loop_skip        (lockdet_loop_skip),
      .lockdet_loop_clear       (lockdet_loop_clear),
      .carrier_chain_doppler    (carrier_chain_doppler),
      .loop_lockdet_power       (loop_lockdet_power),
      .loop_carrier_gain        (loop_carrier_gain),
      .loop_carrier_busy        (loop_carrier_busy),
      .loop_carrier_doppler_load(loop_carrier_doppler_load),
      .loop_carrier_sweep_step  (loop_carrier_sweep_step)
  );

  logic loop_lockdet_valid;

  assign loop_lockdet_valid = loop_lockdet_power.valid;

  // LOCK DETECTOR
  logic [MetricWidth-1:0] lockdet_carrier_metric;
  logic [            7:0] lockdet_carrier_falselock_count;
  logic                   lockdet_carrier_busy;

  apd_carrier_lockdet u_lockdet (
      .clk                            (clk),
      .rst_n                          (rst_n),
      .loop_lockdet_power             (loop_lockdet_power),
      .carrier_lockdet_cfg            (lockdet_cfg),
      .carrier_lockdet_on             (mode_q.loop_on),
      .carrier_lockdet_track_on       (mode_q.track_on),
      .carrier_lockdet_sweep_entry    (mode_q.sweep_entry),
      .carrier_lockdet_flag_restart   (flag_restart),
      .carrier_supervisor_prelock     (carrier_supervisor_prelock),
      .carrier_supervisor_lock        (carrier_supervisor_lock),
      .carrier_supervisor_settled     (carrier_supervisor_settled),
      .lockdet_loop_skip              (lockdet_loop_skip),
      .lockdet_loop_clear             (lockdet_loop_clear),
      .lockdet_carrier_metric         (lockdet_carrier_metric),
      .lockdet_carrier_falselock_count(lockdet_carrier_falselock_count),
      .lockdet_carrier_busy           (lockdet_carrier_busy)
  );

  // DOPPLER MEAN
  logic                           average_clear;
  logic signed [DopplerWidth-1:0] average_hostif_doppler_q;

  assign average_clear = state < RxPnVerify;

  apd_carrier_average u_average (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .carrier_average_clear   (average_clear),
      .carrier_average_hold    (supervisor_carrier_ctrl.locks_held),
      .loop_average_load       (loop_carrier_doppler_load),
      .carrier_chain_doppler   (carrier_chain_doppler),
      .average_hostif_doppler_q(average_hostif_doppler_q)
  );

  // STATUS
  always_comb begin
    carrier_hostif_status.doppler         = carrier_chain_doppler;
    carrier_hostif_status.doppler_avg     = average_hostif_doppler_q;
    carrier_hostif_status.lock_metric     = lockdet_carrier_metric;
    carrier_hostif_status.arm_gain        = loop_carrier_gain;
    carrier_hostif_status.falselock_count = lockdet_carrier_falselock_count;
  end

  // Inputs that carrier recovery does not use, and strobes read by the checker
  logic unused_inputs;

  assign unused_inputs = ^{codegen_carrier_replica.early,
                           codegen_carrier_replica.prompt,
                           codegen_carrier_replica.late,
                           codegen_carrier_replica.step,
                           codegen_carrier_replica.epoch,
                           codegen_carrier_replica.phase,
                           symsync_carrier_hsym.second,
                           supervisor_carrier_ctrl.dttl_restart,
                           supervisor_carrier_reacq.coast,
                           supervisor_carrier_reacq.window,
                           loop_carrier_busy,
                           lockdet_carrier_busy,
                           loop_carrier_sweep_step,
                           loop_lockdet_valid};

endmodule
