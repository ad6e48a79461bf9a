// Flat-port testbench wrapper around the code tracking loop.
module apd_tb_dll
  import apd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // REPLICA AND HALF-SYMBOL STROBE
    input  logic                              rep_valid,
    input  logic signed [        BbWidth-1:0] rep_re,
    input  logic signed [        BbWidth-1:0] rep_im,
    input  logic                              rep_early,
    input  logic                              rep_prompt,
    input  logic                              rep_late,
    input  logic                              rep_step,
    input  logic                              rep_slewing,
    input  logic        [  HalfChipWidth-1:0] rep_phase,
    input  logic                              hsym_valid,
    input  logic                              hsym_second,
    // CONFIGURATION
    input  logic        [ GainShiftWidth-1:0] cfg_pull_kp_shift,
    input  logic        [ GainShiftWidth-1:0] cfg_pull_ki_shift,
    input  logic        [ GainShiftWidth-1:0] cfg_track_kp_shift,
    input  logic        [ GainShiftWidth-1:0] cfg_track_ki_shift,
    input  logic        [  PullWideWidth-1:0] cfg_pull_wide,
    input  logic        [                7:0] cfg_settle_len,
    input  logic        [               15:0] cfg_settle_thresh,
    input  logic        [  AidRatioWidth-1:0] cfg_aid_ratio,
    input  logic        [                3:0] cfg_corr_shift,
    // SUPERVISOR AND CARRIER
    input  logic        [                3:0] ctrl_state,
    input  logic                              ctrl_entry,
    input  logic                              ctrl_fast_reacq,
    input  logic                              handover_valid,
    input  logic signed [CodeOffsetWidth-1:0] handover_rate,
    input  logic signed [   DopplerWidth-1:0] doppler,
    // OUTPUTS
    output logic signed [CodeOffsetWidth-1:0] rate_loop,
    output logic signed [CodeOffsetWidth-1:0] rate_aid,
    output logic                              settled,
    output logic        [               15:0] status_discriminator,
    output logic        [CodeOffsetWidth-1:0] status_integrator
);

  replica_t    codegen_dll_replica;
  hsym_t       symsync_dll_hsym;
  dll_cfg_t    hostif_dll_cfg;
  sup_ctrl_t   supervisor_dll_ctrl;
  dll_status_t dll_hostif_status;
  code_rate_t  acq_dll_handover;

  // INPUT BUNDLES
  always_comb begin
    codegen_dll_replica            = '0;
    codegen_dll_replica.valid      = rep_valid;
    codegen_dll_replica.sample.re  = rep_re;
    codegen_dll_replica.sample.im  = rep_im;
    codegen_dll_replica.early      = rep_early;
    codegen_dll_replica.prompt     = rep_prompt;
    codegen_dll_replica.late       = rep_late;
    codegen_dll_replica.step       = rep_step;
    codegen_dll_replica.slewing    = rep_slewing;
    codegen_dll_replica.phase      = rep_phase;

    symsync_dll_hsym               = '0;
    symsync_dll_hsym.valid         = hsym_valid;
    symsync_dll_hsym.second        = hsym_second;

    hostif_dll_cfg                 = '0;
    hostif_dll_cfg.pull_kp_shift   = cfg_pull_kp_shift;
    hostif_dll_cfg.pull_ki_shift   = cfg_pull_ki_shift;
    hostif_dll_cfg.track_kp_shift  = cfg_track_kp_shift;
    hostif_dll_cfg.track_ki_shift  = cfg_track_ki_shift;
    hostif_dll_cfg.pull_wide       = cfg_pull_wide;
    hostif_dll_cfg.settle_len      = cfg_settle_len;
    hostif_dll_cfg.settle_thresh   = cfg_settle_thresh;
    hostif_dll_cfg.aid_ratio       = cfg_aid_ratio;
    hostif_dll_cfg.corr_shift      = cfg_corr_shift;

    supervisor_dll_ctrl            = '0;
    supervisor_dll_ctrl.state      = rx_state_e'(ctrl_state);
    supervisor_dll_ctrl.entry      = ctrl_entry;
    supervisor_dll_ctrl.fast_reacq = ctrl_fast_reacq;

    acq_dll_handover.valid         = handover_valid;
    acq_dll_handover.rate          = handover_rate;
  end

  // UNIT
  apd_dll u_dll (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .codegen_dll_replica   (codegen_dll_replica),
      .symsync_dll_hsym      (symsync_dll_hsym),
      .hostif_dll_cfg        (hostif_dll_cfg),
      .acq_dll_handover      (acq_dll_handover),
      .supervisor_dll_ctrl   (supervisor_dll_ctrl),
      .carrier_dll_doppler   (doppler),
      .dll_codegen_loop      (rate_loop),
      .dll_codegen_aid       (rate_aid),
      .dll_supervisor_settled(settled),
      .dll_hostif_status     (dll_hostif_status)
  );

  // OUTPUT FIELDS
  assign status_discriminator = dll_hostif_status.discriminator;
  assign status_integrator    = dll_hostif_status.integrator;

endmodule
