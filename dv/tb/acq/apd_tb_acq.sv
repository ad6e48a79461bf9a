// Flat-port testbench wrapper around the acquisition engine.
module apd_tb_acq
  import apd_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // REPLICA
    input  logic                               rep_valid,
    input  logic signed [         BbWidth-1:0] rep_re,
    input  logic signed [         BbWidth-1:0] rep_im,
    input  logic                               rep_early,
    input  logic                               rep_prompt,
    input  logic                               rep_late,
    input  logic signed [     ShapedWidth-1:0] rep_shaped,
    input  logic                               rep_step,
    input  logic                               rep_slewing,
    input  logic                               rep_epoch,
    input  logic        [   HalfChipWidth-1:0] rep_phase,
    // DESPREAD PROMPT
    input  logic                               prompt_valid,
    input  logic signed [     PromptWidth-1:0] prompt_re,
    input  logic signed [     PromptWidth-1:0] prompt_im,
    // CONFIGURATION
    input  logic        [     SegLenWidth-1:0] cfg_seg_len,
    input  logic        [   DwellLenWidth-1:0] cfg_dwell_len,
    input  logic        [                 4:0] cfg_energy_shift,
    input  logic        [                 3:0] cfg_input_shift,
    input  logic        [                23:0] cfg_thresh_mult,
    input  logic        [                 3:0] cfg_floor_shift,
    input  logic        [                 3:0] cfg_verify_a,
    input  logic        [                 3:0] cfg_verify_b,
    input  logic        [                 7:0] cfg_holdin_misses,
    input  logic        [ CodeOffsetWidth-1:0] cfg_bin_step,
    input  logic        [    RateBinWidth-1:0] cfg_bin_count,
    input  logic        [                 9:0] cfg_code_blocks,
    input  logic        [                 3:0] cfg_holdin_shift,
    input  logic        [                15:0] cfg_holdin_mult,
    // SUPERVISOR AND CODE GENERATOR
    input  logic        [                 3:0] ctrl_state,
    input  logic                               ctrl_entry,
    input  logic                               ctrl_fast_reacq,
    input  logic        [ReacqWindowWidth-1:0] reacq_window,
    input  logic                               slew_busy,
    input  logic signed [ CodeOffsetWidth-1:0] coast_rate,
    output logic                               slew_valid,
    output logic                               slew_advance,
    output logic        [       SlewWidth-1:0] slew_count,
    output logic signed [ CodeOffsetWidth-1:0] rate_bin,
    // EVENTS
    output logic                               detect,
    output logic                               verified,
    output logic                               verify_fail,
    output logic                               search_wrap,
    output logic                               pn_lock,
    output logic                               pn_miss,
    output logic                               handover_valid,
    output logic signed [ CodeOffsetWidth-1:0] handover_rate,
    // STATUS
    output logic        [     AcqHypWidth-1:0] status_peak_index,
    output logic        [  AcqEnergyWidth-1:0] status_peak_energy,
    output logic        [  AcqEnergyWidth-1:0] status_noise_floor,
    output logic        [  AcqEnergyWidth-1:0] status_threshold,
    output logic        [       AcqHypWidth:0] status_cross_count,
    output logic        [                15:0] status_dwell_count,
    output logic        [                15:0] status_detect_count,
    output logic        [    RateBinWidth-1:0] status_bin,
    output logic        [                15:0] status_wrap_count,
    // HOLD-IN MONITOR
    output logic                               holdin_dwell_end,
    output logic        [  AcqEnergyWidth-1:0] holdin_energy,
    output logic        [  AcqEnergyWidth-1:0] holdin_threshold
);

  replica_t                          codegen_acq_replica;
  prompt_t                           carrier_acq_prompt;
  acq_cfg_t                          hostif_acq_cfg;
  sup_ctrl_t                         supervisor_acq_ctrl;
  reacq_t                            supervisor_acq_reacq;
  slew_t                             acq_codegen_slew;
  acq_status_t                       acq_hostif_status;
  code_rate_t                        acq_dll_handover;
  logic signed [CodeOffsetWidth-1:0] codegen_chain_coast_rate;

  // FAST REACQUISITION PORT
  // Other benches share this wrapper without driving the fast reacquisition inputs, which start
  // from random values, so they are used only when +fast_reacq_port is given.
  logic                              fast_port_enable;

  initial fast_port_enable = $test$plusargs("fast_reacq_port") != 0;

  // INPUT BUNDLES
  always_comb begin
    codegen_acq_replica            = '0;
    codegen_acq_replica.valid      = rep_valid;
    codegen_acq_replica.sample.re  = rep_re;
    codegen_acq_replica.sample.im  = rep_im;
    codegen_acq_replica.early      = rep_early;
    codegen_acq_replica.prompt     = rep_prompt;
    codegen_acq_replica.late       = rep_late;
    codegen_acq_replica.shaped     = rep_shaped;
    codegen_acq_replica.step       = rep_step;
    codegen_acq_replica.slewing    = rep_slewing;
    codegen_acq_replica.epoch      = rep_epoch;
    codegen_acq_replica.phase      = rep_phase;

    carrier_acq_prompt             = '0;
    carrier_acq_prompt.valid       = prompt_valid;
    carrier_acq_prompt.value.re    = prompt_re;
    carrier_acq_prompt.value.im    = prompt_im;

    hostif_acq_cfg                 = '0;
    hostif_acq_cfg.seg_len         = cfg_seg_len;
    hostif_acq_cfg.dwell_len       = cfg_dwell_len;
    hostif_acq_cfg.energy_shift    = cfg_energy_shift;
    hostif_acq_cfg.input_shift     = cfg_input_shift;
    hostif_acq_cfg.thresh_mult     = cfg_thresh_mult;
    hostif_acq_cfg.floor_shift     = cfg_floor_shift;
    hostif_acq_cfg.verify_a        = cfg_verify_a;
    hostif_acq_cfg.verify_b        = cfg_verify_b;
    hostif_acq_cfg.holdin_misses   = cfg_holdin_misses;
    hostif_acq_cfg.bin_step        = cfg_bin_step;
    hostif_acq_cfg.bin_count       = cfg_bin_count;
    hostif_acq_cfg.code_blocks     = cfg_code_blocks;
    hostif_acq_cfg.holdin_shift    = cfg_holdin_shift;
    hostif_acq_cfg.holdin_mult     = cfg_holdin_mult;

    supervisor_acq_ctrl            = '0;
    supervisor_acq_ctrl.state      = rx_state_e'(ctrl_state);
    supervisor_acq_ctrl.entry      = ctrl_entry;
    supervisor_acq_ctrl.fast_reacq = fast_port_enable && ctrl_fast_reacq;

    supervisor_acq_reacq           = '0;
    supervisor_acq_reacq.window    = fast_port_enable ? reacq_window : '0;

    codegen_chain_coast_rate       = fast_port_enable ? coast_rate : '0;
  end

  // UNIT
  apd_acq u_acq (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .codegen_acq_replica       (codegen_acq_replica),
      .carrier_acq_prompt        (carrier_acq_prompt),
      .hostif_acq_cfg            (hostif_acq_cfg),
      .supervisor_acq_ctrl       (supervisor_acq_ctrl),
      .supervisor_acq_reacq      (supervisor_acq_reacq),
      .codegen_acq_slew_busy     (slew_busy),
      .codegen_chain_coast_rate  (codegen_chain_coast_rate),
      .acq_codegen_slew          (acq_codegen_slew),
      .acq_codegen_bin           (rate_bin),
      .acq_supervisor_detect     (detect),
      .acq_supervisor_verified   (verified),
      .acq_supervisor_verify_fail(verify_fail),
      .acq_supervisor_search_wrap(search_wrap),
      .acq_supervisor_pn_lock    (pn_lock),
      .acq_supervisor_pn_miss    (pn_miss),
      .acq_dll_handover          (acq_dll_handover),
      .acq_hostif_status         (acq_hostif_status)
  );

  // OUTPUT FIELDS
  assign slew_valid          = acq_codegen_slew.valid;
  assign slew_advance        = acq_codegen_slew.advance;
  assign slew_count          = acq_codegen_slew.count;
  assign status_peak_index   = acq_hostif_status.peak_index;
  assign status_peak_energy  = acq_hostif_status.peak_energy;
  assign status_noise_floor  = acq_hostif_status.noise_floor;
  assign status_threshold    = acq_hostif_status.threshold;
  assign status_cross_count  = acq_hostif_status.cross_count;
  assign status_dwell_count  = acq_hostif_status.dwell_count;
  assign status_detect_count = acq_hostif_status.detect_count;
  assign status_bin          = acq_hostif_status.bin;
  assign status_wrap_count   = acq_hostif_status.wrap_count;
  assign handover_valid      = acq_dll_handover.valid;
  assign handover_rate       = acq_dll_handover.rate;

  // Monitor taps on the hold-in dwell, as a verifier binds them
  assign holdin_dwell_end    = u_acq.u_holdin.dwell_end;
  assign holdin_energy       = u_acq.u_holdin.total_next;
  assign holdin_threshold    = u_acq.u_holdin.threshold_q;

endmodule
