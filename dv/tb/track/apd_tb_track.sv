// Tracking subsystem wired as in the top level, fed with baseband at the front-end output.
module apd_tb_track
  import apd_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // BASEBAND AND RATE BIN
    input  logic                               bb_valid,
    input  logic signed  [        BbWidth-1:0] bb_re,
    input  logic signed  [        BbWidth-1:0] bb_im,
    input  logic signed  [CodeOffsetWidth-1:0] bin,
    input  logic                               handover_valid,
    input  logic signed  [CodeOffsetWidth-1:0] handover_rate,
    // RECEIVE STATE
    input  logic         [                3:0] ctrl_state,
    input  logic                               ctrl_entry,
    input  logic                               ctrl_dttl_restart,
    input  logic                               ctrl_locks_held,
    // CONFIGURATION
    input  codegen_cfg_t                       codegen_cfg,
    input  dll_cfg_t                           dll_cfg,
    input  carrier_cfg_t                       carrier_cfg,
    input  symsync_cfg_t                       symsync_cfg,
    // CARRIER
    output logic signed  [   DopplerWidth-1:0] doppler,
    output logic                               carrier_prelock,
    output logic                               carrier_lock,
    output logic                               carrier_settled,
    output logic         [               15:0] carrier_lock_metric,
    output logic         [               15:0] carrier_arm_gain,
    output logic         [                7:0] carrier_falselock_count,
    output logic signed  [   DopplerWidth-1:0] carrier_doppler_avg,
    // CODE
    output logic                               code_settled,
    output logic signed  [CodeOffsetWidth-1:0] code_loop,
    output logic signed  [CodeOffsetWidth-1:0] code_aid,
    output logic signed  [CodeOffsetWidth-1:0] code_coast_rate,
    output logic         [  HalfChipWidth-1:0] code_phase,
    output logic                               code_valid,
    // SYMBOLS
    output logic                               hsym_valid,
    output logic                               hsym_second,
    output logic                               symbol_valid,
    output logic signed  [      SoftWidth-1:0] symbol_value,
    output logic                               timing_settled,
    output logic                               timing_no_transition,
    output logic                               symbol_lock,
    output logic                               symbol_resolved,
    // DESPREAD PROMPT
    output logic                               prompt_valid,
    output logic signed  [    PromptWidth-1:0] prompt_re,
    output logic signed  [    PromptWidth-1:0] prompt_im
);

  bb_t                                   frontend_chain_bb;
  sup_ctrl_t                             supervisor_chain_ctrl;
  replica_t                              codegen_chain_replica;
  prompt_t                               carrier_chain_prompt;
  hsym_t                                 symsync_chain_hsym;
  symbol_t                               symsync_hostif_symbol;
  slew_t                                 acq_codegen_slew;
  logic                                  codegen_acq_slew_busy;

  logic signed     [CodeOffsetWidth-1:0] dll_codegen_loop;
  logic signed     [CodeOffsetWidth-1:0] dll_codegen_aid;
  reacq_t                                supervisor_chain_reacq;
  code_rate_t                            acq_dll_handover;
  logic signed     [CodeOffsetWidth-1:0] codegen_chain_coast_rate;

  codegen_status_t                       codegen_hostif_status;
  dll_status_t                           dll_hostif_status;
  carrier_status_t                       carrier_hostif_status;
  symsync_status_t                       symsync_hostif_status;

  // INPUT BUNDLES
  always_comb begin
    frontend_chain_bb                  = '0;
    frontend_chain_bb.valid            = bb_valid;
    frontend_chain_bb.sample.re        = bb_re;
    frontend_chain_bb.sample.im        = bb_im;
    supervisor_chain_ctrl              = '0;
    supervisor_chain_ctrl.state        = rx_state_e'(ctrl_state);
    supervisor_chain_ctrl.entry        = ctrl_entry;
    supervisor_chain_ctrl.dttl_restart = ctrl_dttl_restart;
    supervisor_chain_ctrl.locks_held   = ctrl_locks_held;
    acq_codegen_slew                   = '0;
    supervisor_chain_reacq             = '0;
    acq_dll_handover.valid             = handover_valid;
    acq_dll_handover.rate              = handover_rate;
  end

  // CODE GENERATOR
  apd_codegen u_codegen (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .frontend_codegen_bb    (frontend_chain_bb),
      .hostif_codegen_cfg     (codegen_cfg),
      .supervisor_codegen_ctrl(supervisor_chain_ctrl),
      .acq_codegen_bin        (bin),
      .dll_codegen_loop       (dll_codegen_loop),
      .dll_codegen_aid        (dll_codegen_aid),
      .acq_codegen_slew       (acq_codegen_slew),
      .codegen_acq_slew_busy  (codegen_acq_slew_busy),
      .codegen_chain_replica  (codegen_chain_replica),
      .codegen_chain_coast_rate(codegen_chain_coast_rate),
      .codegen_hostif_status  (codegen_hostif_status)
  );

  // CODE TRACKING
  apd_dll u_dll (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .codegen_dll_replica   (codegen_chain_replica),
      .symsync_dll_hsym      (symsync_chain_hsym),
      .hostif_dll_cfg        (dll_cfg),
      .acq_dll_handover      (acq_dll_handover),
      .supervisor_dll_ctrl   (supervisor_chain_ctrl),
      .carrier_dll_doppler   (doppler),
      .dll_codegen_loop      (dll_codegen_loop),
      .dll_codegen_aid       (dll_codegen_aid),
      .dll_supervisor_settled(code_settled),
      .dll_hostif_status     (dll_hostif_status)
  );

  // CARRIER RECOVERY
  apd_carrier u_carrier (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .codegen_carrier_replica   (codegen_chain_replica),
      .symsync_carrier_hsym      (symsync_chain_hsym),
      .hostif_carrier_cfg        (carrier_cfg),
      .supervisor_carrier_ctrl   (supervisor_chain_ctrl),
      .supervisor_carrier_reacq  (supervisor_chain_reacq),
      .carrier_chain_doppler     (doppler),
      .carrier_chain_prompt      (carrier_chain_prompt),
      .carrier_supervisor_prelock(carrier_prelock),
      .carrier_supervisor_lock   (carrier_lock),
      .carrier_supervisor_settled(carrier_settled),
      .carrier_hostif_status     (carrier_hostif_status)
  );

  // SYMBOL SYNCHRONIZER
  apd_symsync u_symsync (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .carrier_symsync_prompt           (carrier_chain_prompt),
      .hostif_symsync_cfg               (symsync_cfg),
      .supervisor_symsync_ctrl          (supervisor_chain_ctrl),
      .symsync_chain_hsym               (symsync_chain_hsym),
      .symsync_hostif_symbol            (symsync_hostif_symbol),
      .symsync_supervisor_timing_settled(timing_settled),
      .symsync_supervisor_no_transition (timing_no_transition),
      .symsync_supervisor_lock          (symbol_lock),
      .symsync_supervisor_resolved      (symbol_resolved),
      .symsync_hostif_status            (symsync_hostif_status)
  );

  // OBSERVED OUTPUTS
  assign carrier_lock_metric     = carrier_hostif_status.lock_metric;
  assign carrier_arm_gain        = carrier_hostif_status.arm_gain;
  assign carrier_falselock_count = carrier_hostif_status.falselock_count;
  assign carrier_doppler_avg     = carrier_hostif_status.doppler_avg;
  assign code_coast_rate         = codegen_chain_coast_rate;
  assign code_loop               = dll_codegen_loop;
  assign code_aid                = dll_codegen_aid;
  assign code_phase              = codegen_chain_replica.phase;
  assign code_valid              = codegen_chain_replica.valid;
  assign hsym_valid              = symsync_chain_hsym.valid;
  assign hsym_second             = symsync_chain_hsym.second;
  assign symbol_valid            = symsync_hostif_symbol.valid;
  assign symbol_value            = symsync_hostif_symbol.value;
  assign prompt_valid            = carrier_chain_prompt.valid;
  assign prompt_re               = carrier_chain_prompt.value.re;
  assign prompt_im               = carrier_chain_prompt.value.im;

endmodule
