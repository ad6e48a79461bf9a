// Formal harness for the supervisor, with every property as one clocked expression.
module apd_supervisor_formal
  import apd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   enable,
    input events_t                events,
    input logic                   hsym_valid,
    input supervisor_cfg_t        cfg,
    input reacq_cfg_t             reacq_cfg,
    input logic            [31:0] doppler
);

  host_ctrl_t         ctrl;
  hsym_t              hsym;
  sup_ctrl_t          chain_ctrl;
  reacq_t             reacq;
  supervisor_status_t status;
  rx_state_e          state;

  assign ctrl.enable = enable;
  assign hsym.valid  = hsym_valid;
  assign hsym.second = 1'b0;

  apd_supervisor #(
      .PrescaleLog2(2)
  ) u_supervisor (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .hostif_supervisor_ctrl     (ctrl),
      .hostif_supervisor_cfg      (cfg),
      .hostif_supervisor_reacq_cfg(reacq_cfg),
      .chain_supervisor_events    (events),
      .symsync_supervisor_hsym    (hsym),
      .carrier_supervisor_doppler (doppler),
      .supervisor_chain_ctrl      (chain_ctrl),
      .supervisor_chain_reacq     (reacq),
      .supervisor_hostif_status   (status)
  );

  assign state = chain_ctrl.state;

  // ENVIRONMENT
  // Reset in the first cycle, then small constant settings so that timeouts and dropouts are
  // reachable within the depth.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
    assume (cfg.eval_len >= 16'd1 && cfg.eval_len <= 16'd3);
    assume (cfg.dropout_count >= 8'd1 && cfg.dropout_count <= 8'd3);
    assume (cfg.timeout_agc <= 16'd2 && cfg.timeout_pullin <= 16'd2);
    assume (cfg.timeout_sweep <= 16'd2 && cfg.timeout_cverify <= 16'd2);
    assume (cfg.timeout_ctrack <= 16'd2 && cfg.timeout_symsync <= 16'd2);
    assume (reacq_cfg.timeout_reacq <= 16'd2);
  end

  // The fast enable may change at any time, the other settings stay constant after reset
  supervisor_cfg_t cfg_prev_q;
  reacq_cfg_t      reacq_cfg_prev_q;

  always_ff @(posedge clk) begin
    cfg_prev_q       <= cfg;
    reacq_cfg_prev_q <= reacq_cfg;
  end

  always_comb begin
    if (!init_q) begin
      assume (cfg == cfg_prev_q);
      assume (reacq_cfg.timeout_reacq == reacq_cfg_prev_q.timeout_reacq);
    end
  end

  // HISTORY
  rx_state_e state_prev_q;
  logic      enable_prev_q;
  logic      lock_prev_q;
  logic      past_valid_q;
  logic      fast_prev_q;
  logic      reacq_enable_prev_q;
  logic      pn_lock_prev_q;
  logic      carrier_lock_prev_q;
  logic      held_prev_q;
  logic      miss_prev_q;
  logic      strobe_prev_q;
  logic      watched_prev_q;
  logic      watched;

  assign watched = events.pn_lock && (events.carrier_lock || state < RxCarrierTrack)
                && (events.symbol_lock || state != RxDataValid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_prev_q        <= RxIdle;
      enable_prev_q       <= 1'b0;
      lock_prev_q         <= 1'b0;
      past_valid_q        <= 1'b0;
      fast_prev_q         <= 1'b0;
      reacq_enable_prev_q <= 1'b0;
      pn_lock_prev_q      <= 1'b0;
      carrier_lock_prev_q <= 1'b0;
      held_prev_q         <= 1'b0;
      miss_prev_q         <= 1'b0;
      strobe_prev_q       <= 1'b0;
      watched_prev_q      <= 1'b0;
    end else begin
      state_prev_q        <= state;
      enable_prev_q       <= enable;
      lock_prev_q         <= events.symbol_lock & events.ambiguity_resolved;
      past_valid_q        <= 1'b1;
      fast_prev_q         <= chain_ctrl.fast_reacq;
      reacq_enable_prev_q <= reacq_cfg.enable;
      pn_lock_prev_q      <= events.pn_lock;
      carrier_lock_prev_q <= events.carrier_lock;
      held_prev_q         <= chain_ctrl.locks_held;
      miss_prev_q         <= events.pn_miss;
      strobe_prev_q       <= hsym_valid;
      watched_prev_q      <= watched;
    end
  end

  // MISSING-LOCK COUNTERS
  logic [7:0] bound;
  logic [7:0] pn_missing_q;
  logic [7:0] carrier_missing_q;
  logic [7:0] symbol_missing_q;
  logic       watch_pn;
  logic       watch_carrier;
  logic       watch_symbol;

  assign bound         = 8'(cfg.dropout_count) * 8'(cfg.eval_len) + 8'(cfg.eval_len) - 8'd1;

  assign watch_pn      = (state >= RxCodePullin) && !(chain_ctrl.entry && state == RxCodePullin);
  assign watch_carrier = state >= RxCarrierTrack;
  assign watch_symbol  = state == RxDataValid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_missing_q      <= '0;
      carrier_missing_q <= '0;
      symbol_missing_q  <= '0;
    end else begin
      if (!watch_pn | events.pn_lock) begin
        pn_missing_q <= '0;
      end else if (hsym_valid & (pn_missing_q != '1)) begin
        pn_missing_q <= pn_missing_q + 1'b1;
      end
      if (!watch_carrier | events.carrier_lock) begin
        carrier_missing_q <= '0;
      end else if (hsym_valid & (carrier_missing_q != '1)) begin
        carrier_missing_q <= carrier_missing_q + 1'b1;
      end
      if (!watch_symbol | events.symbol_lock) begin
        symbol_missing_q <= '0;
      end else if (hsym_valid & (symbol_missing_q != '1)) begin
        symbol_missing_q <= symbol_missing_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  logic checking;
  assign checking = rst_n & past_valid_q;

  a_idle_needs_enable :
  assert property (@(posedge clk)
    !(checking && state_prev_q == RxIdle && !enable_prev_q) || state == RxIdle);

  a_disable_to_idle :
  assert property (@(posedge clk) !(checking && !enable_prev_q) || state == RxIdle);

  a_forward_single_step :
  assert property (@(posedge clk)
    !(checking && state > state_prev_q) || state == rx_state_e'(state_prev_q + 1'b1));

  a_backward_targets :
  assert property (@(posedge clk)
    !(checking && state < state_prev_q)
    || state == RxIdle || state == RxPnSearch || state == RxCarrierSweep
    || state == RxSymbolSync || (state == RxPnVerify && chain_ctrl.fast_reacq));

  a_data_valid_entry :
  assert property (@(posedge clk)
    !(checking && state == RxDataValid && state_prev_q != RxDataValid) || lock_prev_q);

  a_data_valid_exit :
  assert property (@(posedge clk)
    !(checking && state_prev_q == RxDataValid && state != RxDataValid)
    || status.dropout || !enable_prev_q);

  a_sweep_after_pn :
  assert property (@(posedge clk)
    !(checking && state == RxCarrierSweep && state_prev_q != RxCarrierSweep)
    || state_prev_q >= RxCodePullin);

  // Only waiting states time out, and a timeout never goes back past a lock that still holds
  a_timeout_in_waiting_states :
  assert property (@(posedge clk)
    !(checking && status.timeout)
    || (state_prev_q >= RxAgcSettle && state_prev_q <= RxSymbolSync
        && state_prev_q != RxPnSearch));

  a_timeout_keeps_pn :
  assert property (@(posedge clk)
    !(checking && status.timeout && pn_lock_prev_q && state_prev_q >= RxCodePullin)
    || state >= RxCodePullin);

  a_timeout_keeps_carrier :
  assert property (@(posedge clk)
    !(checking && status.timeout && pn_lock_prev_q && carrier_lock_prev_q
      && state_prev_q >= RxCarrierTrack)
    || state == state_prev_q);

  a_fast_states :
  assert property (@(posedge clk)
    !(rst_n && chain_ctrl.fast_reacq)
    || state == RxPnVerify || state == RxCodePullin || state == RxCarrierSweep
    || state == RxCarrierVerify);

  a_fast_start :
  assert property (@(posedge clk)
    !(checking && chain_ctrl.fast_reacq && !fast_prev_q)
    || (state_prev_q >= RxCarrierTrack && status.dropout && reacq_enable_prev_q));

  a_fast_with_entry :
  assert property (@(posedge clk)
    !(checking && chain_ctrl.fast_reacq != fast_prev_q) || chain_ctrl.entry);

  a_coast :
  assert property (@(posedge clk)
    !rst_n || reacq.coast == (chain_ctrl.fast_reacq && state == RxPnVerify));

  // Lock hold: only in tracking states after their entry, set only at a strobe with every watched
  // lock, cleared by a strobe with one missing and by a missed hold-in dwell
  a_held_tracking :
  assert property (@(posedge clk)
    !(rst_n && chain_ctrl.locks_held) || (state >= RxCodePullin && !chain_ctrl.entry));

  a_held_rises_with_locks :
  assert property (@(posedge clk)
    !(checking && chain_ctrl.locks_held && !held_prev_q) || (strobe_prev_q && watched_prev_q));

  a_held_missed_evaluation :
  assert property (@(posedge clk)
    !(checking && strobe_prev_q && !watched_prev_q) || !chain_ctrl.locks_held);

  a_held_after_miss :
  assert property (@(posedge clk) !(checking && miss_prev_q) || !chain_ctrl.locks_held);

  a_state_legal :
  assert property (@(posedge clk) !rst_n || state <= RxDataValid);

  a_pn_dropout_bound :
  assert property (@(posedge clk) !(rst_n && watch_pn && pn_missing_q >= bound));

  a_carrier_dropout_bound :
  assert property (@(posedge clk) !(rst_n && watch_carrier && carrier_missing_q >= bound));

  a_symbol_dropout_bound :
  assert property (@(posedge clk) !(rst_n && watch_symbol && symbol_missing_q >= bound));

  // REACHABILITY
  c_data_valid :
  cover property (@(posedge clk) rst_n && state == RxDataValid);

  c_data_valid_dropout :
  cover property (@(posedge clk) rst_n && state_prev_q == RxDataValid && status.dropout);

  c_symbol_timeout :
  cover property (@(posedge clk) rst_n && chain_ctrl.dttl_restart && state == RxSymbolSync);

  c_fast_complete :
  cover property (@(posedge clk) checking && fast_prev_q && state == RxCarrierTrack);

  c_fast_fallback :
  cover property (@(posedge clk)
    checking && fast_prev_q && state_prev_q == RxPnVerify && state == RxPnSearch);

  c_held_in_data_valid :
  cover property (@(posedge clk) rst_n && chain_ctrl.locks_held && state == RxDataValid);

  c_sweep_without_transitions :
  cover property (@(posedge clk)
    checking && state == RxCarrierSweep && state_prev_q == RxCodePullin && !events.timing_settled);

endmodule
