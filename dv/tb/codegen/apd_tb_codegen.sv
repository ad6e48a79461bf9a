// Flat-port testbench wrapper around the code generator.
module apd_tb_codegen
  import apd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // BASEBAND
    input  logic                              bb_valid,
    input  logic signed [        BbWidth-1:0] bb_re,
    input  logic signed [        BbWidth-1:0] bb_im,
    // CONFIGURATION
    input  logic        [   CodeNcoWidth-1:0] cfg_chip_rate,
    input  logic        [  LfsrStagesMax-1:0] cfg_lfsr1_taps,
    input  logic        [  LfsrStagesMax-1:0] cfg_lfsr1_init,
    input  logic        [   LfsrLenWidth-1:0] cfg_lfsr1_len,
    input  logic        [  LfsrStagesMax-1:0] cfg_lfsr2_taps,
    input  logic        [  LfsrStagesMax-1:0] cfg_lfsr2_init,
    input  logic        [   LfsrLenWidth-1:0] cfg_lfsr2_len,
    input  logic                              cfg_gold,
    input  logic        [CodePeriodWidth-1:0] cfg_period,
    // SUPERVISOR
    input  logic        [                3:0] ctrl_state,
    input  logic                              ctrl_entry,
    input  logic                              ctrl_dttl_restart,
    input  logic                              ctrl_fast_reacq,
    input  logic                              ctrl_locks_held,
    input  logic                              reacq_coast,
    // RATE OFFSETS AND SLEW
    input  logic signed [CodeOffsetWidth-1:0] rate_bin,
    input  logic signed [CodeOffsetWidth-1:0] rate_loop,
    input  logic signed [CodeOffsetWidth-1:0] rate_aid,
    input  logic                              slew_valid,
    input  logic                              slew_advance,
    input  logic        [      SlewWidth-1:0] slew_count,
    output logic                              slew_busy,
    // REPLICA
    output logic                              rep_valid,
    output logic signed [        BbWidth-1:0] rep_re,
    output logic signed [        BbWidth-1:0] rep_im,
    output logic                              rep_early,
    output logic                              rep_prompt,
    output logic                              rep_late,
    output logic signed [    ShapedWidth-1:0] rep_shaped,
    output logic                              rep_step,
    output logic                              rep_slewing,
    output logic                              rep_epoch,
    output logic        [  HalfChipWidth-1:0] rep_phase,
    // STATUS
    output logic        [CodePeriodWidth-1:0] status_code_chip,
    output logic        [CodeOffsetWidth-1:0] status_rate_offset,
    output logic signed [CodeOffsetWidth-1:0] coast_rate
);

  bb_t             frontend_codegen_bb;
  codegen_cfg_t    hostif_codegen_cfg;
  sup_ctrl_t       supervisor_codegen_ctrl;
  reacq_t          supervisor_codegen_reacq;
  slew_t           acq_codegen_slew;
  replica_t        codegen_chain_replica;
  codegen_status_t codegen_hostif_status;

  // INPUT BUNDLES
  always_comb begin
    frontend_codegen_bb                  = '0;
    frontend_codegen_bb.valid            = bb_valid;
    frontend_codegen_bb.sample.re        = bb_re;
    frontend_codegen_bb.sample.im        = bb_im;

    hostif_codegen_cfg                   = '0;
    hostif_codegen_cfg.chip_rate         = cfg_chip_rate;
    hostif_codegen_cfg.lfsr1_taps        = cfg_lfsr1_taps;
    hostif_codegen_cfg.lfsr1_init        = cfg_lfsr1_init;
    hostif_codegen_cfg.lfsr1_len         = cfg_lfsr1_len;
    hostif_codegen_cfg.lfsr2_taps        = cfg_lfsr2_taps;
    hostif_codegen_cfg.lfsr2_init        = cfg_lfsr2_init;
    hostif_codegen_cfg.lfsr2_len         = cfg_lfsr2_len;
    hostif_codegen_cfg.gold              = cfg_gold;
    hostif_codegen_cfg.period            = cfg_period;

    supervisor_codegen_ctrl              = '0;
    supervisor_codegen_ctrl.state        = rx_state_e'(ctrl_state);
    supervisor_codegen_ctrl.entry        = ctrl_entry;
    supervisor_codegen_ctrl.dttl_restart = ctrl_dttl_restart;
    supervisor_codegen_ctrl.fast_reacq   = ctrl_fast_reacq;
    supervisor_codegen_ctrl.locks_held   = ctrl_locks_held;

    supervisor_codegen_reacq             = '0;
    supervisor_codegen_reacq.coast       = reacq_coast;

    acq_codegen_slew                     = '0;
    acq_codegen_slew.valid               = slew_valid;
    acq_codegen_slew.advance             = slew_advance;
    acq_codegen_slew.count               = slew_count;
  end

  // UNIT
  apd_codegen u_codegen (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .frontend_codegen_bb     (frontend_codegen_bb),
      .hostif_codegen_cfg      (hostif_codegen_cfg),
      .supervisor_codegen_ctrl (supervisor_codegen_ctrl),
      .supervisor_codegen_reacq(supervisor_codegen_reacq),
      .acq_codegen_bin         (rate_bin),
      .dll_codegen_loop        (rate_loop),
      .dll_codegen_aid         (rate_aid),
      .acq_codegen_slew        (acq_codegen_slew),
      .codegen_acq_slew_busy   (slew_busy),
      .codegen_chain_replica   (codegen_chain_replica),
      .codegen_chain_coast_rate(coast_rate),
      .codegen_hostif_status   (codegen_hostif_status)
  );

  // OUTPUT FIELDS
  assign rep_valid          = codegen_chain_replica.valid;
  assign rep_re             = codegen_chain_replica.sample.re;
  assign rep_im             = codegen_chain_replica.sample.im;
  assign rep_early          = codegen_chain_replica.early;
  assign rep_prompt         = codegen_chain_replica.prompt;
  assign rep_late           = codegen_chain_replica.late;
  assign rep_shaped         = codegen_chain_replica.shaped;
  assign rep_step           = codegen_chain_replica.step;
  assign rep_slewing        = codegen_chain_replica.slewing;
  assign rep_epoch          = codegen_chain_replica.epoch;
  assign rep_phase          = codegen_chain_replica.phase;
  assign status_code_chip   = codegen_hostif_status.code_chip;
  assign status_rate_offset = codegen_hostif_status.rate_offset;

endmodule
