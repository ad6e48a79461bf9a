// LFSR pair, half-chip register and replica slews.
module apd_codegen_chips
  import apd_pkg::*;
  import apd_codegen_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic mode_chips_restart,
    input logic input_chips_apply,  // apply edge of a sample
    input logic nco_chips_step_q,
    input logic nco_chips_ready_q,
    input codegen_cfg_t hostif_chips_cfg,
    input slew_t acq_chips_slew,
    output logic chips_acq_busy_q,
    output logic chips_output_stepped,  // carry taken at this apply edge
    output chip_window_t chips_shape_window,
    output logic [HalfChipWidth-1:0] chips_output_phase_q
);

  logic [LfsrStagesMax-1:0] lfsr1_q;
  logic [LfsrStagesMax-1:0] lfsr2_q;
  logic [              3:0] taps_q;  // half-chips h-2 .. h+1
  logic [HalfChipWidth-1:0] phase_last_q;  // 2P - 1
  logic [HalfChipWidth-1:0] phase_reload_q;  // 2P - 3
  logic                     reset_restart_q;  // first cycle after reset
  logic                     slew_active_q;
  logic                     slew_advance_q;
  logic [    SlewWidth-1:0] slew_left_q;

  localparam logic [LfsrLenWidth-1:0] LenMax = LfsrLenWidth'(LfsrStagesMax - 1);
  localparam logic [CodePeriodWidth-1:0] PeriodMin = CodePeriodWidth'(3);

  logic [CodePeriodWidth-1:0] cfg_period;
  logic [   LfsrLenWidth-1:0] cfg_len1;
  logic [   LfsrLenWidth-1:0] cfg_len2;
  logic [  LfsrStagesMax-1:0] mask1;
  logic [  LfsrStagesMax-1:0] mask2;
  logic [  LfsrStagesMax-1:0] init1;
  logic [  LfsrStagesMax-1:0] init2;
  logic [  LfsrStagesMax-1:0] start1_chip1;
  logic [  LfsrStagesMax-1:0] start2_chip1;
  logic [  LfsrStagesMax-1:0] start1_chip2;
  logic [  LfsrStagesMax-1:0] start2_chip2;
  logic                       lead_chip;
  logic                       chip0;
  logic                       chip1;
  logic                       slew_accept;
  logic                       absorb;
  logic                       advance_step;
  logic                       slew_step;
  logic                       register_step;
  logic                       lfsr_step;
  logic                       lfsr_reload;
  logic                       restart_load;
  logic                       unused_rate;

  function automatic logic [LfsrStagesMax-1:0] stage_mask(input logic [LfsrLenWidth-1:0] len);
    for (int i = 0; i < LfsrStagesMax; i++) stage_mask[i] = (i <= int'(len));
  endfunction

  function automatic logic [LfsrStagesMax-1:0] lfsr_next(input logic [LfsrStagesMax-1:0] state,
                                                         input logic [LfsrStagesMax-1:0] taps,
                                                         input logic [LfsrStagesMax-1:0] mask);
    lfsr_next = {state[LfsrStagesMax-2:0], ^(state & taps & mask)} & mask;
  endfunction

  function automatic logic lfsr_out(input logic [LfsrStagesMax-1:0] state,
                                    input logic [LfsrLenWidth-1:0] len);
    lfsr_out = state[len];
  endfunction

  function automatic logic code_chip(
      input logic [LfsrStagesMax-1:0] state1, input logic [LfsrStagesMax-1:0] state2,
      input logic [LfsrLenWidth-1:0] len1, input logic [LfsrLenWidth-1:0] len2, input logic gold);
    code_chip = lfsr_out(state1, len1) ^ (gold & lfsr_out(state2, len2));
  endfunction

  assign unused_rate = ^hostif_chips_cfg.chip_rate;

  // CONFIGURATION LIMITS
  // Lengths above 19 and periods below 3 are taken at the nearest legal value,
  // so that no setting reads a stage that does not exist.
  assign cfg_len1 = (hostif_chips_cfg.lfsr1_len > LenMax) ? LenMax : hostif_chips_cfg.lfsr1_len;
  assign cfg_len2 = (hostif_chips_cfg.lfsr2_len > LenMax) ? LenMax : hostif_chips_cfg.lfsr2_len;
  assign cfg_period = (hostif_chips_cfg.period < PeriodMin) ? PeriodMin : hostif_chips_cfg.period;

  // RESTART POSITION
  // The register restarts at h = 2 so that all five taps hold known chips
  // (0, 0, 1, 1 and the LFSRs at chip 2) without running the code backwards.
  assign mask1 = stage_mask(cfg_len1);
  assign mask2 = stage_mask(cfg_len2);
  assign init1 = hostif_chips_cfg.lfsr1_init & mask1;
  assign init2 = hostif_chips_cfg.lfsr2_init & mask2;
  assign start1_chip1 = lfsr_next(init1, hostif_chips_cfg.lfsr1_taps, mask1);
  assign start2_chip1 = lfsr_next(init2, hostif_chips_cfg.lfsr2_taps, mask2);
  assign start1_chip2 = lfsr_next(start1_chip1, hostif_chips_cfg.lfsr1_taps, mask1);
  assign start2_chip2 = lfsr_next(start2_chip1, hostif_chips_cfg.lfsr2_taps, mask2);
  assign chip0 = code_chip(init1, init2, cfg_len1, cfg_len2, hostif_chips_cfg.gold);
  assign chip1 = code_chip(start1_chip1, start2_chip1, cfg_len1, cfg_len2, hostif_chips_cfg.gold);

  // The first cycle after reset loads the taps and LFSRs as IDLE does, because
  // their start values come from the configuration. No step can meet this
  // load, since the NCO carry and the slew are clear after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_restart_q <= 1'b1;
    end else if (reset_restart_q) begin
      reset_restart_q <= 1'b0;
    end
  end

  assign restart_load = mode_chips_restart | reset_restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_last_q   <= '0;
      phase_reload_q <= '0;
    end else if (restart_load) begin
      phase_last_q   <= {cfg_period, 1'b0} - HalfChipWidth'(1);
      phase_reload_q <= {cfg_period, 1'b0} - HalfChipWidth'(3);
    end
  end

  // SLEW CONTROL
  assign slew_accept  = acq_chips_slew.valid & ~slew_active_q & ~mode_chips_restart;
  assign absorb       = input_chips_apply & slew_active_q & ~slew_advance_q & nco_chips_step_q;
  assign advance_step = ~input_chips_apply & slew_active_q & slew_advance_q & nco_chips_ready_q;
  assign slew_step    = absorb | advance_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_active_q  <= 1'b0;
      slew_advance_q <= 1'b0;
      slew_left_q    <= '0;
    end else if (mode_chips_restart) begin
      slew_active_q <= 1'b0;
      slew_left_q   <= '0;
    end else if (slew_accept) begin
      slew_active_q  <= acq_chips_slew.count != '0;
      slew_advance_q <= acq_chips_slew.advance;
      slew_left_q    <= acq_chips_slew.count;
    end else if (slew_step) begin
      slew_left_q <= slew_left_q - 1'b1;
      if (slew_left_q == SlewWidth'(1)) slew_active_q <= 1'b0;
    end
  end

  assign chips_acq_busy_q = slew_active_q;

  // HALF-CHIP REGISTER
  assign chips_output_stepped = input_chips_apply & nco_chips_step_q & ~absorb;
  assign register_step = chips_output_stepped | advance_step;
  assign lfsr_step = register_step & chips_output_phase_q[0];
  assign lfsr_reload = chips_output_phase_q == phase_reload_q;
  assign lead_chip = code_chip(lfsr1_q, lfsr2_q, cfg_len1, cfg_len2, hostif_chips_cfg.gold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chips_output_phase_q <= HalfChipWidth'(RestartHalfChip);
      taps_q               <= '0;
    end else if (restart_load) begin
      chips_output_phase_q <= HalfChipWidth'(RestartHalfChip);
      taps_q               <= {chip1, chip1, chip0, chip0};
    end else if (register_step) begin
      chips_output_phase_q <= (chips_output_phase_q == phase_last_q) ? '0
                            : chips_output_phase_q + 1'b1;
      taps_q <= {lead_chip, taps_q[3:1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr1_q <= '0;
      lfsr2_q <= '0;
    end else if (restart_load) begin
      lfsr1_q <= start1_chip2;
      lfsr2_q <= start2_chip2;
    end else if (lfsr_step) begin
      lfsr1_q <= lfsr_reload ? init1 : lfsr_next(lfsr1_q, hostif_chips_cfg.lfsr1_taps, mask1);
      lfsr2_q <= lfsr_reload ? init2 : lfsr_next(lfsr2_q, hostif_chips_cfg.lfsr2_taps, mask2);
    end
  end

  assign chips_shape_window = '{
          prior: taps_q[0],
          late: taps_q[1],
          prompt: taps_q[2],
          early: taps_q[3],
          following: lead_chip
      };

endmodule
