// Strobe, ambiguity and soft-symbol assertions on the symbol synchronizer ports.
module apd_symsync_checker
  import apd_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input prompt_t      carrier_symsync_prompt,
    input symsync_cfg_t hostif_symsync_cfg,
    input sup_ctrl_t    supervisor_symsync_ctrl,
    input hsym_t        symsync_chain_hsym,
    input symbol_t      symsync_hostif_symbol,
    input logic         symsync_supervisor_timing_settled,
    input logic         symsync_supervisor_no_transition,
    input logic         symsync_supervisor_lock,
    input logic         symsync_supervisor_resolved
);

  localparam int unsigned SoftLatency = 8;  // hsym valid to symbol valid, cycles
  localparam longint unsigned Turn = 64'd1 << HsymRateWidth;

  rx_state_e state;
  logic      dttl_state;
  logic      second_strobe;

  assign state = supervisor_symsync_ctrl.state;
  assign dttl_state = (state == RxSymbolSync) || (state == RxDataValid);
  assign second_strobe = symsync_chain_hsym.valid && symsync_chain_hsym.second;

  // STROBE SPACING
  // The loop offset is clamped to a quarter of hsym_rate, and a scan step
  // moves the phase back by at most half a window. Both bounds hold in every
  // state for a rate in the supported range that has not changed since the
  // previous strobe.
  longint unsigned                     samples_q;
  longint unsigned                     longest;
  longint unsigned                     shortest;
  longint unsigned                     scan_step;
  logic            [HsymRateWidth-1:0] rate_q;
  logic                                strobe_seen_q;
  logic                                rate_held;
  logic                                previous_second_q;
  logic                                resolved_held_q;

  assign scan_step = 2 * (((12 * longint'(hostif_symsync_cfg.hsym_rate)) > (64'd1 << 30)) ?
      (64'd1 << 30) : (12 * longint'(hostif_symsync_cfg.hsym_rate)));
  assign longest = ((Turn + scan_step) * 4) / (3 * longint'(hostif_symsync_cfg.hsym_rate) + 1) + 2;
  assign shortest = (Turn * 4) / (5 * longint'(hostif_symsync_cfg.hsym_rate) + 1);
  assign rate_held = strobe_seen_q && (rate_q == hostif_symsync_cfg.hsym_rate) &&
      (hostif_symsync_cfg.hsym_rate >= (32'd1 << 20)) &&
      (hostif_symsync_cfg.hsym_rate <= (32'd1 << 28));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samples_q         <= '0;
      strobe_seen_q     <= 1'b0;
      rate_q            <= '0;
      previous_second_q <= 1'b0;
      resolved_held_q   <= 1'b0;
    end else begin
      if (symsync_chain_hsym.valid) begin
        samples_q         <= '0;
        strobe_seen_q     <= 1'b1;
        rate_q            <= hostif_symsync_cfg.hsym_rate;
        previous_second_q <= symsync_chain_hsym.second;
        resolved_held_q   <= symsync_supervisor_resolved;
      end else if (carrier_symsync_prompt.valid) begin
        samples_q <= samples_q + 1;
      end
      if (rate_q != hostif_symsync_cfg.hsym_rate) strobe_seen_q <= symsync_chain_hsym.valid;
      if (!symsync_supervisor_resolved) resolved_held_q <= 1'b0;
    end
  end

  a_strobe_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) rate_held |-> (samples_q < longest));

  a_strobe_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
    (symsync_chain_hsym.valid && rate_held) |-> (samples_q + 1 >= shortest));

  // The $past history is valid only once reset has been released long enough.
  logic [3:0] history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (history_q != 4'hf) begin
      history_q <= history_q + 4'd1;
    end
  end

  // SLOT ORDERING
  a_strobe_after_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    (symsync_chain_hsym.valid && (history_q != 0)) |-> $past(
      carrier_symsync_prompt.valid
  ));

  a_second_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    symsync_chain_hsym.second |-> symsync_chain_hsym.valid);

  // AMBIGUITY
  a_second_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
    (symsync_chain_hsym.valid && resolved_held_q && symsync_supervisor_resolved)
      |-> (symsync_chain_hsym.second != previous_second_q));

  // SOFT SYMBOLS
  a_symbol_per_second_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(history_q) > SoftLatency) |->
      (symsync_hostif_symbol.valid == $past(
      second_strobe && (state == RxDataValid), SoftLatency
  )));

  a_symbol_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
    symsync_hostif_symbol.valid |-> (symsync_hostif_symbol.value != {1'b1, {(SoftWidth - 1) {1'b0}}}));

  // STATUS LEVELS
  a_timing_levels_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (symsync_supervisor_timing_settled || symsync_supervisor_no_transition)
      |-> ((state >= RxCodePullin) && (state <= RxCarrierTrack)));

  a_dttl_levels_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (symsync_supervisor_lock || symsync_supervisor_resolved) |-> dttl_state);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        symsync_chain_hsym,
        symsync_hostif_symbol,
        symsync_supervisor_timing_settled,
        symsync_supervisor_no_transition,
        symsync_supervisor_lock,
        symsync_supervisor_resolved
      }
  ));

  c_resolved :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(symsync_supervisor_resolved));

  c_no_transition :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(symsync_supervisor_no_transition));

  c_timing_settled :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(symsync_supervisor_timing_settled));

  c_symbol_lock :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(symsync_supervisor_lock));

  c_symbol_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(symsync_supervisor_lock));

  c_dttl_restart :
  cover property (@(posedge clk) disable iff (!rst_n) supervisor_symsync_ctrl.dttl_restart);

  c_resolution_lost_in_data_valid :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(
      symsync_supervisor_resolved
  ) && (supervisor_symsync_ctrl.state == RxDataValid));

endmodule

bind apd_symsync apd_symsync_checker u_apd_symsync_checker (
    .clk                              (clk),
    .rst_n                            (rst_n),
    .carrier_symsync_prompt           (carrier_symsync_prompt),
    .hostif_symsync_cfg               (hostif_symsync_cfg),
    .supervisor_symsync_ctrl          (supervisor_symsync_ctrl),
    .symsync_chain_hsym               (symsync_chain_hsym),
    .symsync_hostif_symbol            (symsync_hostif_symbol),
    .symsync_supervisor_timing_settled(symsync_supervisor_timing_settled),
    .symsync_supervisor_no_transition (symsync_supervisor_no_transition),
    .symsync_supervisor_lock          (symsync_supervisor_lock),
    .symsync_supervisor_resolved      (symsync_supervisor_resolved)
);
