// Acquisition engine with segment replay through 256 correlators, search, verify and hold-in.
module apd_acq
  import apd_pkg::*;
  import apd_acq_pkg::*;
#(
    // The full size is the package value of the same name
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned AcqCorrelators = apd_pkg::AcqCorrelators
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  replica_t                          codegen_acq_replica,
    input  prompt_t                           carrier_acq_prompt,
    input  acq_cfg_t                          hostif_acq_cfg,
    input  sup_ctrl_t                         supervisor_acq_ctrl,
    input  reacq_t                            supervisor_acq_reacq,
    input  logic                              codegen_acq_slew_busy,
    output slew_t                             acq_codegen_slew,
    output logic signed [CodeOffsetWidth-1:0] acq_codegen_bin,
    output logic                              acq_supervisor_detect,
    output logic                              acq_supervisor_verified,
    output logic                              acq_supervisor_verify_fail,
    output logic                              acq_supervisor_search_wrap,
    output logic                              acq_supervisor_pn_lock,
    output acq_status_t                       acq_hostif_status
);

  // REDUCED SIZE
  // Layout may close a build with fewer correlator groups, each with its own lane, line slice and
  // register file. Such a build holds only the first 16 AcqCorrelators hypotheses of a block.
  localparam int unsigned GroupCount = AcqCorrelators / GroupSize;

  if ((GroupCount * GroupSize != AcqCorrelators) || (GroupCount < 2) || (GroupCount > Groups)
      || ((GroupCount & (GroupCount - 1)) != 0)) begin : g_size_check
    $error("apd_acq: AcqCorrelators must be 32, 64, 128 or 256");
  end

  // INTERNAL SIGNALS
  seg_offer_t                         ctrl_segment_offer;
  logic                               ctrl_segment_abort;
  logic                               segment_ctrl_start;
  logic                               segment_ctrl_step;
  logic          [ HalfChipWidth-1:0] segment_ctrl_phase;
  replay_ctrl_t                       segment_line_ctrl_p1;
  seg_word_t                          segment_line_word_p1;
  replay_t       [    GroupCount-1:0] line_corr_replay_p4;
  logic          [AcqCorrelators-1:0] line_corr_code_p4;
  coh_t          [    GroupCount-1:0] corr_lane_shadow;
  drain_t                             corr_energy_drain;
  dwell_result_t                      energy_ctrl_result;
  logic          [     CellWidth-1:0] ctrl_energy_threshold;
  window_t                            ctrl_energy_window;
  logic          [     CellWidth-1:0] ctrl_holdin_threshold;
  logic                               ctrl_holdin_active;
  logic                               ctrl_holdin_start;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               ctrl_status_training;
  logic                               ctrl_dwell_open;
  /* verilator lint_on UNUSEDSIGNAL */

  // SEGMENT BUFFER AND REPLAY
  apd_acq_segment u_segment (
      .clk                 (clk),
      .rst_n               (rst_n),
      .codegen_acq_replica (codegen_acq_replica),
      .ctrl_segment_offer  (ctrl_segment_offer),
      .ctrl_segment_abort  (ctrl_segment_abort),
      .segment_ctrl_start  (segment_ctrl_start),
      .segment_ctrl_step   (segment_ctrl_step),
      .segment_ctrl_phase  (segment_ctrl_phase),
      .segment_line_ctrl_p1(segment_line_ctrl_p1),
      .segment_line_word_p1(segment_line_word_p1)
  );

  // CODE LINE
  apd_acq_codeline #(
      .Correlators(AcqCorrelators)
  ) u_codeline (
      .clk                 (clk),
      .rst_n               (rst_n),
      .segment_line_ctrl_p1(segment_line_ctrl_p1),
      .segment_line_word_p1(segment_line_word_p1),
      .line_corr_replay_p4 (line_corr_replay_p4),
      .line_corr_code_p4   (line_corr_code_p4)
  );

  // CORRELATORS
  apd_acq_correlators #(
      .Correlators(AcqCorrelators)
  ) u_correlators (
      .clk                (clk),
      .rst_n              (rst_n),
      .line_corr_replay_p4(line_corr_replay_p4),
      .line_corr_code_p4  (line_corr_code_p4),
      .corr_lane_shadow   (corr_lane_shadow),
      .corr_energy_drain  (corr_energy_drain)
  );

  // ENERGY LANES AND CELLS
  apd_acq_energy #(
      .Correlators(AcqCorrelators)
  ) u_energy (
      .clk                  (clk),
      .rst_n                (rst_n),
      .corr_energy_drain    (corr_energy_drain),
      .corr_lane_shadow     (corr_lane_shadow),
      .ctrl_energy_threshold(ctrl_energy_threshold),
      .ctrl_energy_window   (ctrl_energy_window),
      .energy_ctrl_result   (energy_ctrl_result)
  );

  // CONTROL
  apd_acq_ctrl u_ctrl (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .hostif_acq_cfg            (hostif_acq_cfg),
      .supervisor_acq_ctrl       (supervisor_acq_ctrl),
      .supervisor_acq_reacq      (supervisor_acq_reacq),
      .codegen_acq_slew_busy     (codegen_acq_slew_busy),
      .segment_ctrl_start        (segment_ctrl_start),
      .segment_ctrl_step         (segment_ctrl_step),
      .segment_ctrl_phase        (segment_ctrl_phase),
      .energy_ctrl_result        (energy_ctrl_result),
      .ctrl_segment_offer        (ctrl_segment_offer),
      .ctrl_segment_abort        (ctrl_segment_abort),
      .ctrl_energy_threshold     (ctrl_energy_threshold),
      .ctrl_energy_window        (ctrl_energy_window),
      .ctrl_holdin_threshold     (ctrl_holdin_threshold),
      .ctrl_holdin_active        (ctrl_holdin_active),
      .ctrl_holdin_start         (ctrl_holdin_start),
      .acq_codegen_slew          (acq_codegen_slew),
      .acq_codegen_bin           (acq_codegen_bin),
      .acq_supervisor_detect     (acq_supervisor_detect),
      .acq_supervisor_verified   (acq_supervisor_verified),
      .acq_supervisor_verify_fail(acq_supervisor_verify_fail),
      .acq_supervisor_search_wrap(acq_supervisor_search_wrap),
      .ctrl_status_training      (ctrl_status_training),
      .ctrl_dwell_open           (ctrl_dwell_open),
      .ctrl_status               (acq_hostif_status)
  );

  // HOLD-IN
  apd_acq_holdin u_holdin (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .carrier_acq_prompt    (carrier_acq_prompt),
      .hostif_acq_cfg        (hostif_acq_cfg),
      .ctrl_holdin_active    (ctrl_holdin_active),
      .ctrl_holdin_start     (ctrl_holdin_start),
      .ctrl_holdin_threshold (ctrl_holdin_threshold),
      .acq_supervisor_pn_lock(acq_supervisor_pn_lock)
  );

endmodule
