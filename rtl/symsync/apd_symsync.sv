// Symbol synchronizer: timing NCO, noncoherent timing loop, DTTL and soft symbols.
module apd_symsync
  import apd_pkg::*;
  import apd_symsync_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  prompt_t         carrier_symsync_prompt,
    input  symsync_cfg_t    hostif_symsync_cfg,
    input  sup_ctrl_t       supervisor_symsync_ctrl,
    output hsym_t           symsync_chain_hsym,
    output symbol_t         symsync_hostif_symbol,
    output logic            symsync_supervisor_timing_settled,
    output logic            symsync_supervisor_no_transition,
    output logic            symsync_supervisor_lock,
    output logic            symsync_supervisor_resolved,
    output symsync_status_t symsync_hostif_status
);

  // MODE DECODE
  rx_state_e state;
  logic      track_range;
  logic      pullin;
  logic      pullin_entry;
  logic      dttl_run;
  logic      gain_run;
  logic      data_valid;
  logic      dttl_restart;
  logic      no_transition;
  logic      timing_run;
  logic      loop_clear;
  logic      held_clear;
  logic      scan_step;
  logic      fast;
  logic      locks_held;
  logic      coast;
  logic      full_entry;
  logic      keep_settled;

  assign state = supervisor_symsync_ctrl.state;
  assign pullin = (state == RxCodePullin);
  assign pullin_entry = pullin && supervisor_symsync_ctrl.entry;
  assign track_range = (state >= RxCodePullin) && (state <= RxCarrierTrack);
  assign dttl_run = (state == RxSymbolSync) || (state == RxDataValid);
  assign gain_run = (state >= RxCarrierTrack) && (state <= RxDataValid);
  assign data_valid = (state == RxDataValid);
  assign dttl_restart = supervisor_symsync_ctrl.dttl_restart;
  assign timing_run = track_range && !no_transition;
  assign fast = supervisor_symsync_ctrl.fast_reacq;
  assign locks_held = supervisor_symsync_ctrl.locks_held;
  assign full_entry = pullin_entry && !fast;

  // A scan step also clears the loop, because an integrator charged at the
  // old position would push against the loop at the new one.
  assign held_clear = full_entry || scan_step || !(timing_run || dttl_run || coast);
  assign loop_clear = held_clear || dttl_restart;

  // Up to 72 samples per half-symbol the windows reach every boundary, so a
  // scan waits for half of notrans_len without transitions. At low C/N0 a
  // block of random data can sum to zero or less by chance, and a step would
  // then throw a settled loop half a window off.
  localparam logic [HsymRateWidth-1:0] ScanRateLimit = 32'd59652324;  // ceil(2^31 / 36)

  logic scan_allowed;
  assign scan_allowed = hostif_symsync_cfg.hsym_rate < ScanRateLimit;

  // COAST LENGTH
  // Half-symbols since every lock last held. A fast pass that comes back within the limit keeps
  // the settle results, since the held rate keeps the timing inside the window for that long.
  localparam int unsigned CoastWidth = 15;

  logic [CoastWidth-1:0] coast_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coast_count_q <= '1;
    end else if (locks_held) begin
      coast_count_q <= '0;
    end else if (symsync_chain_hsym.valid && (coast_count_q != '1)) begin
      coast_count_q <= coast_count_q + 1'b1;
    end
  end

  assign keep_settled = pullin_entry && fast && (coast_count_q != '1);

  // COAST
  // Only a fast pass coasts. Freezing the DTTL in DATA_VALID when its lock and locks_held were
  // gone lost DATA_VALID at 48.3 dB-Hz, where the lock drops for a while with the signal present.
  assign coast = (state == RxPnVerify) && fast;

  // INPUT SAMPLE
  prompt_cplx_t sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
    end else if (carrier_symsync_prompt.valid) begin
      sample_q <= carrier_symsync_prompt.value;
    end
  end

  // TIMING NCO
  logic                           sample_valid;
  window_flags_t                  sample_flags;
  logic                           sample_parity;
  logic signed   [PhaseWidth-1:0] loop_offset;
  logic                           mid_parity;
  hsym_t                          hsym;

  apd_symsync_nco u_nco (
      .clk          (clk),
      .rst_n        (rst_n),
      .prompt_valid (carrier_symsync_prompt.valid),
      .hsym_rate    (hostif_symsync_cfg.hsym_rate),
      .dttl_window  (hostif_symsync_cfg.dttl_window),
      .loop_offset  (loop_offset),
      .scan_step    (scan_step),
      .mid_parity   (mid_parity),
      .sample_valid (sample_valid),
      .sample_flags (sample_flags),
      .sample_parity(sample_parity),
      .hsym         (hsym)
  );

  // NONCOHERENT TIMING
  loop_error_t                  timing_error;
  logic                         timing_settled;
  logic        [ErrorWidth-1:0] timing_average;

  apd_symsync_timing u_timing (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample_valid (sample_valid),
      .sample_flags (sample_flags),
      .sample       (sample_q),
      .loop_run     (timing_run),
      .scan_allowed (scan_allowed),
      .pullin       (pullin),
      .track_range  (track_range),
      .restart      (pullin_entry),
      .keep_settled (keep_settled),
      .scan_len     (hostif_symsync_cfg.scan_len),
      .notrans_len  (hostif_symsync_cfg.notrans_len),
      .settle_len   (hostif_symsync_cfg.settle_len),
      .settle_thresh(hostif_symsync_cfg.settle_thresh),
      .timing_error (timing_error),
      .scan_step    (scan_step),
      .settled      (timing_settled),
      .no_transition(no_transition),
      .error_average(timing_average)
  );

  // DTTL
  loop_error_t                   dttl_error;
  logic                          boundary_valid;
  logic                          boundary_parity;
  logic                          boundary_transition;
  logic                          dttl_lock;
  logic        [MetricWidth-1:0] lock_metric;
  logic        [  GainWidth-1:0] gain;
  symbol_t                       symbol;

  apd_symsync_dttl u_dttl (
      .clk                (clk),
      .rst_n              (rst_n),
      .sample_valid       (sample_valid),
      .sample_flags       (sample_flags),
      .sample_re          (sample_q.re),
      .sample_parity      (sample_parity),
      .hsym_second        (hsym.second),
      .gain_run           (gain_run),
      .dttl_run           (dttl_run),
      .data_valid         (data_valid),
      .restart            (dttl_restart),
      .arm_shift          (hostif_symsync_cfg.arm_shift),
      .lock_shift         (hostif_symsync_cfg.lock_shift),
      .lock_thresh        (hostif_symsync_cfg.lock_thresh),
      .amp_ref            (hostif_symsync_cfg.amp_ref),
      .amp_shift          (hostif_symsync_cfg.amp_shift),
      .dttl_error         (dttl_error),
      .boundary_valid     (boundary_valid),
      .boundary_parity    (boundary_parity),
      .boundary_transition(boundary_transition),
      .lock               (dttl_lock),
      .lock_metric        (lock_metric),
      .gain               (gain),
      .symbol             (symbol)
  );

  // AMBIGUITY
  logic                       resolved;
  logic [AmbigCountWidth-1:0] count_even;
  logic [AmbigCountWidth-1:0] count_odd;

  apd_symsync_ambiguity u_ambiguity (
      .clk                (clk),
      .rst_n              (rst_n),
      .boundary_valid     (boundary_valid),
      .boundary_parity    (boundary_parity),
      .boundary_transition(boundary_transition),
      .lock               (dttl_lock),
      .active             (dttl_run),
      .restart            (dttl_restart),
      .ambig_len          (hostif_symsync_cfg.ambig_len),
      .ambig_margin       (hostif_symsync_cfg.ambig_margin),
      .resolved           (resolved),
      .mid_parity         (mid_parity),
      .count_even         (count_even),
      .count_odd          (count_odd)
  );

  // LOOP FILTER
  loop_error_t                      loop_error;
  logic        [GainShiftWidth-1:0] kp_shift;
  logic        [GainShiftWidth-1:0] ki_shift;

  always_comb begin
    if (dttl_run) begin
      loop_error = dttl_error;
      kp_shift   = hostif_symsync_cfg.dttl_kp_shift;
      ki_shift   = hostif_symsync_cfg.dttl_ki_shift;
    end else begin
      loop_error = timing_error;
      kp_shift   = hostif_symsync_cfg.timing_kp_shift;
      ki_shift   = hostif_symsync_cfg.timing_ki_shift;
    end
  end

  apd_symsync_loop u_loop (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (loop_clear),
      .held_clear (held_clear),
      .held_update(locks_held),
      .coast      (coast),
      .error      (loop_error),
      .kp_shift   (kp_shift),
      .ki_shift   (ki_shift),
      .hsym_rate  (hostif_symsync_cfg.hsym_rate),
      .offset     (loop_offset)
  );

  // OUTPUTS
  always_comb begin
    symsync_hostif_status              = '0;
    symsync_hostif_status.gain         = gain;
    symsync_hostif_status.lock_metric  = lock_metric;
    symsync_hostif_status.timing_error = timing_average;
    symsync_hostif_status.count_even   = count_even;
    symsync_hostif_status.count_odd    = count_odd;
    symsync_hostif_status.mid_parity   = mid_parity;
  end

  assign symsync_chain_hsym = hsym;
  assign symsync_hostif_symbol = symbol;
  assign symsync_supervisor_timing_settled = timing_settled;
  assign symsync_supervisor_no_transition = no_transition;
  assign symsync_supervisor_lock = dttl_lock;
  assign symsync_supervisor_resolved = resolved;

endmodule
