// Ordering, enable and dropout-bound assertions on the supervisor ports.
module apd_supervisor_checker
  import apd_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input host_ctrl_t         hostif_supervisor_ctrl,
    input supervisor_cfg_t    hostif_supervisor_cfg,
    input reacq_cfg_t         hostif_supervisor_reacq_cfg,
    input events_t            chain_supervisor_events,
    input hsym_t              symsync_supervisor_hsym,
    input sup_ctrl_t          supervisor_chain_ctrl,
    input reacq_t             supervisor_chain_reacq,
    input supervisor_status_t supervisor_hostif_status
);

  rx_state_e state;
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
  events_t   events;

  assign state = supervisor_chain_ctrl.state;
  assign events = chain_supervisor_events;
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
      enable_prev_q       <= hostif_supervisor_ctrl.enable;
      lock_prev_q         <= events.symbol_lock & events.ambiguity_resolved;
      past_valid_q        <= 1'b1;
      fast_prev_q         <= supervisor_chain_ctrl.fast_reacq;
      reacq_enable_prev_q <= hostif_supervisor_reacq_cfg.enable;
      pn_lock_prev_q      <= events.pn_lock;
      carrier_lock_prev_q <= events.carrier_lock;
      held_prev_q         <= supervisor_chain_ctrl.locks_held;
      miss_prev_q         <= events.pn_miss;
      strobe_prev_q       <= symsync_supervisor_hsym.valid;
      watched_prev_q      <= watched;
    end
  end

  // DROPOUT BOUND
  // A run of missing strobes gets its deadline at its first strobe and again at every change of
  // eval_len or dropout_count, because an apply moves the end of the interval in progress.
  localparam int Locks = 3;  // PN, carrier, symbol

  logic [     31:0] eval_len;
  logic [     31:0] dropout_count;
  logic [     31:0] eval_len_prev_q;
  logic [     31:0] dropout_count_prev_q;
  logic             dropout_cfg_changed;
  logic             watch_pn;
  logic             watch_carrier;
  logic             watch_symbol;
  logic [Locks-1:0] lock_watch;
  logic [Locks-1:0] lock_set;
  logic [     31:0] position_q           [Locks];  // strobes of the interval in progress
  logic [     31:0] missing_q            [Locks];  // strobes in a row with the lock clear
  logic [     31:0] deadline_q           [Locks];  // missing strobes by which the dropout is due
  logic [     31:0] deadline             [Locks];

  assign eval_len = (hostif_supervisor_cfg.eval_len == '0) ? 32'd1
                                                           : 32'(hostif_supervisor_cfg.eval_len);
  assign dropout_count = (hostif_supervisor_cfg.dropout_count == '0) ? 32'd1
                       : 32'(hostif_supervisor_cfg.dropout_count);
  assign dropout_cfg_changed = (eval_len != eval_len_prev_q)
                             || (dropout_count != dropout_count_prev_q);

  assign watch_pn = (state >= RxCodePullin)
                  && !(supervisor_chain_ctrl.entry && state == RxCodePullin);
  assign watch_carrier = state >= RxCarrierTrack;
  assign watch_symbol = state == RxDataValid;
  assign lock_watch = {watch_symbol, watch_carrier, watch_pn};
  assign lock_set = {events.symbol_lock, events.carrier_lock, events.pn_lock};

  // Strobes left in the interval in progress, then the whole intervals still needed
  always_comb begin
    for (int index = 0; index < Locks; index++) begin
      logic [31:0] left;
      logic [31:0] whole;
      left = (position_q[index] + 32'd1 >= eval_len) ? 32'd1 : eval_len - position_q[index];
      whole = (missing_q[index] >= position_q[index]) ? dropout_count - 32'd1 : dropout_count;
      deadline[index] = missing_q[index] + left + whole * eval_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_len_prev_q      <= 32'd1;
      dropout_count_prev_q <= 32'd1;
      for (int index = 0; index < Locks; index++) begin
        position_q[index] <= '0;
        missing_q[index]  <= '0;
        deadline_q[index] <= '0;
      end
    end else begin
      eval_len_prev_q      <= eval_len;
      dropout_count_prev_q <= dropout_count;
      for (int index = 0; index < Locks; index++) begin
        if (!lock_watch[index]) begin
          position_q[index] <= '0;
          missing_q[index]  <= '0;
          deadline_q[index] <= '0;
        end else begin
          // An interval ends at the first strobe at which it holds eval_len strobes
          if (symsync_supervisor_hsym.valid) begin
            position_q[index] <= (position_q[index] + 32'd1 >= eval_len) ? '0
                               : position_q[index] + 32'd1;
            missing_q[index] <= lock_set[index] ? '0 : missing_q[index] + 32'd1;
          end
          if ((symsync_supervisor_hsym.valid && !lock_set[index] && missing_q[index] == '0)
              || (dropout_cfg_changed && missing_q[index] != '0)) begin
            deadline_q[index] <= deadline[index];
          end
        end
      end
    end
  end

  // CONCURRENT PROPERTIES
  // IDLE is left only with enable set
  a_idle_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == RxIdle) && !hostif_supervisor_ctrl.enable |=> state == RxIdle);

  // Disable returns to IDLE from every state
  a_disable_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !hostif_supervisor_ctrl.enable |=> state == RxIdle);

  // Forward moves are single steps
  a_forward_single_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state > state_prev_q) |-> (past_valid_q && (state == rx_state_e'(state_prev_q + 1'b1))));

  // Backward moves land only on IDLE, PN_SEARCH, CARRIER_SWEEP or SYMBOL_SYNC, or on PN_VERIFY
  // at the start of a fast pass
  a_backward_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state < state_prev_q) |->
      ((state inside {RxIdle, RxPnSearch, RxCarrierSweep, RxSymbolSync})
       || ((state == RxPnVerify) && supervisor_chain_ctrl.fast_reacq)));

  // DATA_VALID needs symbol lock and a resolved ambiguity
  a_data_valid_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == RxDataValid) && (state_prev_q != RxDataValid) |-> lock_prev_q);

  // DATA_VALID is left only on a dropout or a disable
  a_data_valid_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_prev_q == RxDataValid) && (state != RxDataValid) |->
      (supervisor_hostif_status.dropout || !enable_prev_q));

  // The sweep never starts before the code is locked
  a_sweep_after_pn :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == RxCarrierSweep) && (state_prev_q != RxCarrierSweep) |->
      (state_prev_q >= RxCodePullin));

  // Entry is high in the first cycle of a new state
  a_entry_on_change :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && (state != state_prev_q) |-> supervisor_chain_ctrl.entry);

  // TIMEOUTS
  // Only waiting states time out, and a timeout never goes back past a lock that still holds
  a_timeout_in_waiting_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    supervisor_hostif_status.timeout |->
      (state_prev_q inside {RxAgcSettle, RxPnVerify, RxCodePullin, RxCarrierSweep,
                            RxCarrierVerify, RxCarrierTrack, RxSymbolSync}));

  a_timeout_keeps_pn :
  assert property (@(posedge clk) disable iff (!rst_n)
    supervisor_hostif_status.timeout && pn_lock_prev_q && (state_prev_q >= RxCodePullin) |->
      state >= RxCodePullin);

  a_timeout_keeps_carrier :
  assert property (@(posedge clk) disable iff (!rst_n)
    supervisor_hostif_status.timeout && pn_lock_prev_q && carrier_lock_prev_q
    && (state_prev_q >= RxCarrierTrack) |-> state == state_prev_q);

  // FAST REACQUISITION
  a_fast_states :
  assert property (@(posedge clk) disable iff (!rst_n)
    supervisor_chain_ctrl.fast_reacq |->
      (state inside {RxPnVerify, RxCodePullin, RxCarrierSweep, RxCarrierVerify}));

  // A fast pass starts only on a dropout out of tracking with the enable set
  a_fast_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    supervisor_chain_ctrl.fast_reacq && !fast_prev_q |->
      (past_valid_q && (state_prev_q >= RxCarrierTrack) && supervisor_hostif_status.dropout
       && reacq_enable_prev_q));

  a_fast_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && (supervisor_chain_ctrl.fast_reacq != fast_prev_q) |->
      supervisor_chain_ctrl.entry);

  a_coast :
  assert property (@(posedge clk) disable iff (!rst_n)
    supervisor_chain_reacq.coast == (supervisor_chain_ctrl.fast_reacq && (state == RxPnVerify)));

  // Lock hold
  a_held_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
    supervisor_chain_ctrl.locks_held |-> (state >= RxCodePullin) && !supervisor_chain_ctrl.entry);

  a_held_rises_with_locks :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && supervisor_chain_ctrl.locks_held && !held_prev_q |->
      strobe_prev_q && watched_prev_q);

  a_held_missed_evaluation :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && strobe_prev_q && !watched_prev_q |-> !supervisor_chain_ctrl.locks_held);

  a_held_after_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && miss_prev_q |-> !supervisor_chain_ctrl.locks_held);

  // Bounded dropout detection
  a_pn_dropout_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(watch_pn && (missing_q[0] != '0) && (missing_q[0] >= deadline_q[0])));

  a_carrier_dropout_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(watch_carrier && (missing_q[1] != '0) && (missing_q[1] >= deadline_q[1])));

  a_symbol_dropout_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(watch_symbol && (missing_q[2] != '0) && (missing_q[2] >= deadline_q[2])));

  // COVER
  c_data_valid :
  cover property (@(posedge clk) disable iff (!rst_n) state == RxDataValid);

  c_dropout :
  cover property (@(posedge clk) disable iff (!rst_n) supervisor_hostif_status.dropout);

  c_fast_complete :
  cover property (@(posedge clk) disable iff (!rst_n) fast_prev_q && (state == RxCarrierTrack));

  c_held_in_data_valid :
  cover property (@(posedge clk) disable iff (!rst_n)
    supervisor_chain_ctrl.locks_held && (state == RxDataValid));

  // Every state and the ways back
  c_agc_settle :
  cover property (@(posedge clk) disable iff (!rst_n) state == RxAgcSettle);

  c_pn_search :
  cover property (@(posedge clk) disable iff (!rst_n) state == RxPnSearch);

  c_pn_verify :
  cover property (@(posedge clk) disable iff (!rst_n) state == RxPnVerify);

  c_code_pullin :
  cover property (@(posedge clk) disable iff (!rst_n) state == RxCodePullin);

  c_carrier_sweep :
  cover property (@(posedge clk) disable iff (!rst_n) state == RxCarrierSweep);

  c_carrier_verify :
  cover property (@(posedge clk) disable iff (!rst_n) state == RxCarrierVerify);

  c_carrier_track :
  cover property (@(posedge clk) disable iff (!rst_n) state == RxCarrierTrack);

  c_symbol_sync :
  cover property (@(posedge clk) disable iff (!rst_n) state == RxSymbolSync);

  c_disable_in_data_valid :
  cover property (@(posedge clk) disable iff (!rst_n)
    (state_prev_q == RxDataValid) && (state == RxIdle));

  c_dropout_in_data_valid :
  cover property (@(posedge clk) disable iff (!rst_n)
    (state_prev_q == RxDataValid) && supervisor_hostif_status.dropout);

  c_pn_verify_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
    (state_prev_q == RxPnVerify) && (state == RxPnSearch));

  c_pn_loss_after_pullin :
  cover property (@(posedge clk) disable iff (!rst_n)
    (state_prev_q >= RxCodePullin) && (state == RxPnSearch));

  c_carrier_verify_fail :
  cover property (@(posedge clk) disable iff (!rst_n)
    (state_prev_q == RxCarrierVerify) && (state == RxCarrierSweep));

  c_carrier_loss_in_track :
  cover property (@(posedge clk) disable iff (!rst_n)
    (state_prev_q >= RxCarrierTrack) && (state == RxCarrierSweep));

  c_symbol_sync_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
    (state_prev_q == RxSymbolSync) && supervisor_hostif_status.timeout);

  c_sweep_without_transitions :
  cover property (@(posedge clk) disable iff (!rst_n)
    (state_prev_q == RxCodePullin) && (state == RxCarrierSweep) && events.timing_no_transition);

endmodule

bind apd_supervisor apd_supervisor_checker u_apd_supervisor_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .hostif_supervisor_ctrl     (hostif_supervisor_ctrl),
    .hostif_supervisor_cfg      (hostif_supervisor_cfg),
    .hostif_supervisor_reacq_cfg(hostif_supervisor_reacq_cfg),
    .chain_supervisor_events    (chain_supervisor_events),
    .symsync_supervisor_hsym    (symsync_supervisor_hsym),
    .supervisor_chain_ctrl      (supervisor_chain_ctrl),
    .supervisor_chain_reacq     (supervisor_chain_reacq),
    .supervisor_hostif_status   (supervisor_hostif_status)
);
