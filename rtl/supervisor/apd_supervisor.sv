// Receive-state machine with dropout watchdog and waiting-state timeouts.
module apd_supervisor
  import apd_pkg::*;
#(
    parameter int unsigned PrescaleLog2 = TimeoutPrescaleLog2  // shortened in formal runs
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  host_ctrl_t                            hostif_supervisor_ctrl,
    input  supervisor_cfg_t                       hostif_supervisor_cfg,
    input  reacq_cfg_t                            hostif_supervisor_reacq_cfg,
    input  events_t                               chain_supervisor_events,
    input  hsym_t                                 symsync_supervisor_hsym,
    input  logic               [DopplerWidth-1:0] carrier_supervisor_doppler,
    output sup_ctrl_t                             supervisor_chain_ctrl,
    output reacq_t                                supervisor_chain_reacq,
    output supervisor_status_t                    supervisor_hostif_status
);

  // A missed hold-in dwell holds locks_held clear for 2^26 cycles, beyond the longest dwell
  localparam int unsigned HoldoffWidth = PrescaleLog2 + 10;
  localparam int unsigned AgeWidth = PrescaleLog2 + TimeoutWidth;

  rx_state_e                    state_q;
  rx_state_e                    state_d;
  logic                         entry_q;
  logic                         reenter;
  logic                         advance;
  logic                         dttl_restart_q;
  logic                         dropout_q;
  logic                         timeout_q;
  logic                         notrans_q;
  logic                         fast_q;
  logic                         fast_d;
  logic                         stored_q;
  logic      [DopplerWidth-1:0] doppler_q;
  logic                         fast_allowed;
  logic      [    AgeWidth-1:0] age_q;
  logic      [TimeoutWidth-1:0] age_units;
  logic                         age_ok;

  logic                         tracking;
  logic                         watched_locks;
  logic                         locks_held_q;
  logic                         holdoff_q;
  logic      [HoldoffWidth-1:0] holdoff_count_q;

  logic                         went_dropout;
  logic                         went_timeout;
  logic                         timed_out;
  logic                         symbol_timeout;
  rx_state_e                    timeout_target;

  logic      [PrescaleLog2-1:0] prescale_q;
  logic      [TimeoutWidth-1:0] wait_q;
  logic      [TimeoutWidth-1:0] wait_next;
  logic      [TimeoutWidth-1:0] timeout_limit;
  logic      [TimeoutWidth-1:0] verify_limit;
  logic      [TimeoutWidth-1:0] sweep_limit;
  logic                         prescale_wrap;

  logic                         watch_pn;
  logic                         watch_carrier;
  logic                         watch_symbol;
  logic                         pn_lost;
  logic                         carrier_lost;
  logic                         symbol_lost;
  logic                         ambiguity_lost;

  events_t                      events;
  logic                         enable;

  assign events = chain_supervisor_events;
  assign enable = hostif_supervisor_ctrl.enable;

  // Search wraps and the half-symbol parity matter to the host and the loops only.
  logic unused_inputs;
  assign unused_inputs = events.acq_search_wrap ^ symsync_supervisor_hsym.second;

  // DROPOUT WATCHDOGS
  // Skip the first cycle of CODE_PULLIN, since acquisition raises PN lock one cycle after entry.
  assign watch_pn      = (state_q >= RxCodePullin) & ~(entry_q & (state_q == RxCodePullin));
  assign watch_carrier = state_q >= RxCarrierTrack;
  assign watch_symbol  = state_q == RxDataValid;

  apd_supervisor_dropout u_pn_dropout (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .supervisor_dropout_watch(watch_pn),
      .chain_dropout_lock      (events.pn_lock),
      .symsync_dropout_hsym    (symsync_supervisor_hsym.valid),
      .hostif_dropout_eval_len (hostif_supervisor_cfg.eval_len),
      .hostif_dropout_count    (hostif_supervisor_cfg.dropout_count),
      .dropout_supervisor_lost (pn_lost)
  );

  apd_supervisor_dropout u_carrier_dropout (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .supervisor_dropout_watch(watch_carrier),
      .chain_dropout_lock      (events.carrier_lock),
      .symsync_dropout_hsym    (symsync_supervisor_hsym.valid),
      .hostif_dropout_eval_len (hostif_supervisor_cfg.eval_len),
      .hostif_dropout_count    (hostif_supervisor_cfg.dropout_count),
      .dropout_supervisor_lost (carrier_lost)
  );

  apd_supervisor_dropout u_symbol_dropout (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .supervisor_dropout_watch(watch_symbol),
      .chain_dropout_lock      (events.symbol_lock),
      .symsync_dropout_hsym    (symsync_supervisor_hsym.valid),
      .hostif_dropout_eval_len (hostif_supervisor_cfg.eval_len),
      .hostif_dropout_count    (hostif_supervisor_cfg.dropout_count),
      .dropout_supervisor_lost (symbol_lost)
  );

  // The resolver already filters its decision, so losing it leaves DATA_VALID at once.
  assign ambiguity_lost = watch_symbol & ~events.ambiguity_resolved;

  // TIMEOUTS
  // A fast pass has its own shorter limit in the two states that replace the search and the sweep.
  assign verify_limit = fast_q ? hostif_supervisor_reacq_cfg.timeout_reacq : '0;
  assign sweep_limit  = fast_q ? hostif_supervisor_reacq_cfg.timeout_reacq
                               : hostif_supervisor_cfg.timeout_sweep;

  always_comb begin
    unique case (state_q)
      RxAgcSettle:     timeout_limit = hostif_supervisor_cfg.timeout_agc;
      RxPnVerify:      timeout_limit = verify_limit;
      RxCodePullin:    timeout_limit = hostif_supervisor_cfg.timeout_pullin;
      RxCarrierSweep:  timeout_limit = sweep_limit;
      RxCarrierVerify: timeout_limit = hostif_supervisor_cfg.timeout_cverify;
      RxCarrierTrack:  timeout_limit = hostif_supervisor_cfg.timeout_ctrack;
      RxSymbolSync:    timeout_limit = hostif_supervisor_cfg.timeout_symsync;
      default:         timeout_limit = '0;
    endcase
  end

  assign prescale_wrap = prescale_q == '1;
  assign wait_next     = wait_q + 1'b1;
  assign timed_out     = prescale_wrap & (timeout_limit != '0) & (wait_next >= timeout_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
      wait_q     <= '0;
    end else if (advance) begin
      prescale_q <= '0;
      wait_q     <= '0;
    end else if (timeout_limit != '0) begin
      prescale_q <= prescale_q + 1'b1;
      if (prescale_wrap & (wait_q != '1)) begin
        wait_q <= wait_next;
      end
    end
  end

  // A timeout goes back to the earliest state whose own lock is missing.
  always_comb begin
    if ((state_q == RxPnVerify) | ((state_q >= RxCodePullin) & ~events.pn_lock)) begin
      timeout_target = RxPnSearch;
    end else if ((state_q >= RxCarrierTrack) & ~events.carrier_lock) begin
      timeout_target = RxCarrierSweep;
    end else if (state_q == RxCarrierVerify) begin
      timeout_target = RxCarrierSweep;
    end else begin
      timeout_target = state_q;
    end
  end

  // LOCK HOLD
  // Acquisition reports missed hold-in dwells only, so after a miss the flag waits out a full
  // dwell before it trusts PN lock again.
  assign tracking = state_q >= RxCodePullin;
  assign watched_locks = events.pn_lock & (events.carrier_lock | ~watch_carrier)
                       & (events.symbol_lock | ~watch_symbol);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_q       <= 1'b0;
      holdoff_count_q <= '0;
    end else if (events.pn_miss) begin
      holdoff_q       <= 1'b1;
      holdoff_count_q <= '0;
    end else if (!tracking) begin
      holdoff_q <= 1'b0;
    end else if (holdoff_q) begin
      holdoff_q       <= holdoff_count_q != '1;
      holdoff_count_q <= holdoff_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locks_held_q <= 1'b0;
    end else if (advance | entry_q | ~tracking | events.pn_miss) begin
      locks_held_q <= 1'b0;
    end else if (symsync_supervisor_hsym.valid) begin
      locks_held_q <= watched_locks & ~holdoff_q;
    end
  end

  // FAST REACQUISITION
  // The stored Doppler comes from the last half-symbol with every lock held in a full pass, and a
  // fresh search forgets it. A store older than timeout_reacq is not used.
  assign age_units = age_q[AgeWidth-1:PrescaleLog2];
  assign age_ok       = (hostif_supervisor_reacq_cfg.timeout_reacq == '0)
                      | (age_units < hostif_supervisor_reacq_cfg.timeout_reacq);
  assign fast_allowed = hostif_supervisor_reacq_cfg.enable & stored_q & age_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q  <= 1'b0;
      doppler_q <= '0;
      age_q     <= '0;
    end else if ((state_q == RxIdle) | (state_q == RxPnSearch)) begin
      stored_q <= 1'b0;
    end else if (symsync_supervisor_hsym.valid & (state_q >= RxCarrierTrack) & ~fast_q
                 & locks_held_q & watched_locks & ~events.pn_miss) begin
      stored_q  <= 1'b1;
      doppler_q <= carrier_supervisor_doppler;
      age_q     <= '0;
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  // NEXT STATE
  always_comb begin
    state_d      = state_q;
    went_dropout = 1'b0;
    went_timeout = 1'b0;

    if (!enable) begin
      state_d = RxIdle;
    end else begin
      unique case (state_q)
        RxIdle: state_d = RxAgcSettle;

        RxAgcSettle: begin
          if (events.agc_settled) begin
            state_d = RxPnSearch;
          end else if (timed_out) begin
            went_timeout = 1'b1;
          end
        end

        RxPnSearch: begin
          if (events.acq_detect) begin
            state_d = RxPnVerify;
          end
        end

        RxPnVerify: begin
          if (events.acq_verified) begin
            state_d = RxCodePullin;
          end else if (events.acq_verify_fail) begin
            state_d = RxPnSearch;
          end else if (timed_out) begin
            state_d      = timeout_target;
            went_timeout = 1'b1;
          end
        end

        // Without data transitions the timing loop never settles, so the code loop alone opens
        // the sweep and the windows free-run.
        RxCodePullin: begin
          if (pn_lost) begin
            state_d      = RxPnSearch;
            went_dropout = 1'b1;
          end else if (events.code_settled
                       & (events.timing_settled | events.timing_no_transition)) begin
            state_d = RxCarrierSweep;
          end else if (timed_out) begin
            state_d      = timeout_target;
            went_timeout = 1'b1;
          end
        end

        RxCarrierSweep: begin
          if (pn_lost) begin
            state_d      = RxPnSearch;
            went_dropout = 1'b1;
          end else if (events.carrier_prelock & ~entry_q) begin
            // Carrier recovery clears a stale preliminary lock one edge after the entry
            state_d = RxCarrierVerify;
          end else if (timed_out) begin
            state_d      = timeout_target;
            went_timeout = 1'b1;
          end
        end

        RxCarrierVerify: begin
          if (pn_lost) begin
            state_d      = RxPnSearch;
            went_dropout = 1'b1;
          end else if (events.carrier_lock) begin
            state_d = RxCarrierTrack;
          end else if (!events.carrier_prelock) begin
            state_d = RxCarrierSweep;
          end else if (timed_out) begin
            state_d      = timeout_target;
            went_timeout = 1'b1;
          end
        end

        RxCarrierTrack: begin
          if (pn_lost) begin
            state_d      = fast_allowed ? RxPnVerify : RxPnSearch;
            went_dropout = 1'b1;
          end else if (carrier_lost) begin
            state_d      = RxCarrierSweep;
            went_dropout = 1'b1;
          end else if (events.carrier_settled) begin
            state_d = RxSymbolSync;
          end else if (timed_out) begin
            state_d      = timeout_target;
            went_timeout = 1'b1;
          end
        end

        RxSymbolSync: begin
          if (pn_lost) begin
            state_d      = fast_allowed ? RxPnVerify : RxPnSearch;
            went_dropout = 1'b1;
          end else if (carrier_lost) begin
            state_d      = RxCarrierSweep;
            went_dropout = 1'b1;
          end else if (events.symbol_lock & events.ambiguity_resolved) begin
            state_d = RxDataValid;
          end else if (timed_out) begin
            state_d      = timeout_target;
            went_timeout = 1'b1;
          end
        end

        RxDataValid: begin
          if (pn_lost) begin
            state_d      = fast_allowed ? RxPnVerify : RxPnSearch;
            went_dropout = 1'b1;
          end else if (carrier_lost) begin
            state_d      = RxCarrierSweep;
            went_dropout = 1'b1;
          end else if (symbol_lost | ambiguity_lost) begin
            state_d      = RxSymbolSync;
            went_dropout = 1'b1;
          end
        end

        default: state_d = RxIdle;
      endcase
    end
  end

  // The fast flag is set by a dropout out of tracking and survives only forward steps up to
  // CARRIER_VERIFY, so every failure or timeout falls back to the full sequence.
  always_comb begin
    fast_d = 1'b0;
    if (went_dropout & (state_q >= RxCarrierTrack)) begin
      fast_d = fast_allowed & ((state_d == RxPnVerify) | (state_d == RxCarrierSweep));
    end else if (fast_q & ~went_timeout) begin
      fast_d = (state_d == rx_state_e'(state_q + 1'b1)) & (state_d <= RxCarrierVerify);
    end
  end

  assign symbol_timeout = went_timeout & (state_q == RxSymbolSync);
  assign reenter        = went_timeout & (state_d == state_q);
  assign advance        = (state_d != state_q) | reenter;

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RxIdle;
    end else if (advance) begin
      state_q <= state_d;
    end
  end

  // The DTTL restart replaces the entry strobe when SYMBOL_SYNC times out into itself.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q        <= 1'b1;
      dttl_restart_q <= 1'b0;
      dropout_q      <= 1'b0;
      timeout_q      <= 1'b0;
    end else begin
      entry_q        <= advance & ~(symbol_timeout & reenter);
      dttl_restart_q <= symbol_timeout;
      dropout_q      <= went_dropout;
      timeout_q      <= went_timeout;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_q <= 1'b0;
    end else if (advance) begin
      fast_q <= fast_d;
    end
  end

  // NO-TRANSITION FLAG
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notrans_q <= 1'b0;
    end else if (symbol_timeout) begin
      notrans_q <= 1'b1;
    end else if (advance & ((state_d == RxIdle) | (state_d == RxDataValid))) begin
      notrans_q <= 1'b0;
    end
  end

  // OUTPUTS
  always_comb begin
    supervisor_chain_ctrl.state           = state_q;
    supervisor_chain_ctrl.entry           = entry_q;
    supervisor_chain_ctrl.dttl_restart    = dttl_restart_q;
    supervisor_chain_ctrl.fast_reacq      = fast_q;
    supervisor_chain_ctrl.locks_held      = locks_held_q;

    supervisor_chain_reacq.coast          = fast_q & (state_q == RxPnVerify);
    supervisor_chain_reacq.window         = hostif_supervisor_reacq_cfg.window;
    supervisor_chain_reacq.doppler        = doppler_q;

    supervisor_hostif_status.state        = state_q;
    supervisor_hostif_status.dropout      = dropout_q;
    supervisor_hostif_status.timeout      = timeout_q;
    supervisor_hostif_status.notrans_flag = notrans_q;
  end

endmodule
