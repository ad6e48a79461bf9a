// Spreading-code replica with early, prompt, late and shaped prompt chips.
module apd_codegen
  import apd_pkg::*;
  import apd_codegen_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  bb_t                                   frontend_codegen_bb,
    input  codegen_cfg_t                          hostif_codegen_cfg,
    input  sup_ctrl_t                             supervisor_codegen_ctrl,
    input  reacq_t                                supervisor_codegen_reacq,
    input  logic signed     [CodeOffsetWidth-1:0] acq_codegen_bin,
    input  logic signed     [CodeOffsetWidth-1:0] dll_codegen_loop,
    input  logic signed     [CodeOffsetWidth-1:0] dll_codegen_aid,
    input  slew_t                                 acq_codegen_slew,
    output logic                                  codegen_acq_slew_busy,
    output replica_t                              codegen_chain_replica,
    output logic signed     [CodeOffsetWidth-1:0] codegen_chain_coast_rate,
    output codegen_status_t                       codegen_hostif_status
);

  logic                                 mode_restart;
  logic                                 mode_divide;
  logic                                 mode_coast;
  logic                                 mode_coast_clear;
  logic                                 mode_coast_hold;
  logic                                 nco_coast_valid;
  logic                                 unused_reacq;
  logic                                 input_apply;
  logic                                 nco_chips_step_q;
  logic                                 nco_chips_ready_q;
  edge_distance_t                       nco_shape_distance_q;
  logic signed    [CodeOffsetWidth-1:0] nco_status_offset_q;
  logic                                 chips_output_stepped;
  chip_window_t                         chips_shape_window;
  logic           [  HalfChipWidth-1:0] chips_output_phase_q;
  logic signed    [    ShapedWidth-1:0] shape_output_value;
  logic                                 valid_q1;
  bb_cplx_t                             sample_q1;
  logic                                 stepped_q1;
  logic                                 slewing_q1;
  logic                                 prompt_zero_q;
  logic                                 prompt_zero;
  replica_t                             replica_q2;
  logic           [CodePeriodWidth-1:0] code_chip_q;
  logic                                 unused_ctrl;

  // MODE
  assign mode_restart = supervisor_codegen_ctrl.state == RxIdle;
  assign mode_divide = supervisor_codegen_ctrl.state inside {RxIdle, RxAgcSettle};
  assign mode_coast = supervisor_codegen_ctrl.fast_reacq & supervisor_codegen_reacq.coast;
  assign mode_coast_clear = mode_restart | (supervisor_codegen_ctrl.state == RxPnSearch);
  assign mode_coast_hold = supervisor_codegen_ctrl.locks_held & ~mode_coast;
  assign input_apply = frontend_codegen_bb.valid & ~mode_restart;
  assign unused_reacq = ^{supervisor_codegen_reacq.window, supervisor_codegen_reacq.doppler};
  assign unused_ctrl = ^{supervisor_codegen_ctrl.entry, supervisor_codegen_ctrl.dttl_restart};

  // CODE NCO
  apd_codegen_nco u_nco (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mode_nco_restart    (mode_restart),
      .mode_nco_divide     (mode_divide),
      .mode_nco_coast      (mode_coast),
      .input_nco_valid     (input_apply),
      .hostif_nco_chip_rate(hostif_codegen_cfg.chip_rate),
      .acq_nco_bin         (acq_codegen_bin),
      .dll_nco_loop        (dll_codegen_loop),
      .dll_nco_aid         (dll_codegen_aid),
      .coast_nco_rate_q    (codegen_chain_coast_rate),
      .nco_chips_step_q    (nco_chips_step_q),
      .nco_shape_distance_q(nco_shape_distance_q),
      .nco_chips_ready_q   (nco_chips_ready_q),
      .nco_status_offset_q (nco_status_offset_q),
      .nco_coast_valid     (nco_coast_valid)
  );

  // COAST RATE
  apd_codegen_coast u_coast (
      .clk               (clk),
      .rst_n             (rst_n),
      .mode_coast_clear  (mode_coast_clear),
      .mode_coast_hold   (mode_coast_hold),
      .input_coast_valid (input_apply),
      .nco_coast_valid   (nco_coast_valid),
      .nco_coast_offset_q(nco_status_offset_q),
      .coast_chain_rate_q(codegen_chain_coast_rate)
  );

  // CHIPS AND SLEWS
  apd_codegen_chips u_chips (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mode_chips_restart  (mode_restart),
      .input_chips_apply   (input_apply),
      .nco_chips_step_q    (nco_chips_step_q),
      .nco_chips_ready_q   (nco_chips_ready_q),
      .hostif_chips_cfg    (hostif_codegen_cfg),
      .acq_chips_slew      (acq_codegen_slew),
      .chips_acq_busy_q    (codegen_acq_slew_busy),
      .chips_output_stepped(chips_output_stepped),
      .chips_shape_window  (chips_shape_window),
      .chips_output_phase_q(chips_output_phase_q)
  );

  // SAMPLE STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= frontend_codegen_bb.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q1  <= '0;
      stepped_q1 <= 1'b0;
      slewing_q1 <= 1'b0;
    end else if (frontend_codegen_bb.valid) begin
      sample_q1  <= frontend_codegen_bb.sample;
      stepped_q1 <= chips_output_stepped;
      slewing_q1 <= codegen_acq_slew_busy & ~mode_restart;
    end
  end

  // SHAPED PROMPT
  apd_codegen_shape u_shape (
      .chips_shape_odd      (chips_output_phase_q[0]),
      .chips_shape_prior    (chips_shape_window.prior),
      .chips_shape_prompt   (chips_shape_window.prompt),
      .chips_shape_following(chips_shape_window.following),
      .nco_shape_distance_q (nco_shape_distance_q),
      .shape_output_value   (shape_output_value)
  );

  // REPLICA OUTPUT
  assign prompt_zero = chips_output_phase_q[HalfChipWidth-1:1] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_zero_q <= 1'b0;
    end else if (mode_restart) begin
      prompt_zero_q <= 1'b0;
    end else if (valid_q1) begin
      prompt_zero_q <= prompt_zero;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replica_q2.valid <= 1'b0;
    end else begin
      replica_q2.valid <= valid_q1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replica_q2.sample  <= '0;
      replica_q2.early   <= 1'b0;
      replica_q2.prompt  <= 1'b0;
      replica_q2.late    <= 1'b0;
      replica_q2.shaped  <= '0;
      replica_q2.step    <= 1'b0;
      replica_q2.slewing <= 1'b0;
      replica_q2.epoch   <= 1'b0;
      replica_q2.phase   <= '0;
    end else if (valid_q1) begin
      replica_q2.sample  <= sample_q1;
      replica_q2.early   <= chips_shape_window.early;
      replica_q2.prompt  <= chips_shape_window.prompt;
      replica_q2.late    <= chips_shape_window.late;
      replica_q2.shaped  <= shape_output_value;
      replica_q2.step    <= stepped_q1;
      replica_q2.slewing <= slewing_q1;
      replica_q2.epoch   <= prompt_zero & ~prompt_zero_q;
      replica_q2.phase   <= chips_output_phase_q;
    end
  end

  assign codegen_chain_replica = replica_q2;

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_chip_q <= '0;
    end else if (valid_q1) begin
      code_chip_q <= chips_output_phase_q[HalfChipWidth-1:1];
    end
  end

  assign codegen_hostif_status = '{code_chip: code_chip_q, rate_offset: nco_status_offset_q};

endmodule
