// Bound assertions of the acquisition engine and its energy lanes.
module apd_acq_checker
  import apd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic        [            1:0] bank_we,
    input logic                          replay_active,
    input logic                          replay_bank,
    input logic                          replay_start,
    input logic                          replay_end,
    input logic                          replay_used,
    input logic        [SegLenWidth-1:0] replay_len,
    input logic                          pending,
    input logic                          complete,
    input logic                          drain_busy,
    input logic                          drain_start,
    input slew_t                         slew,
    input logic                          slew_busy,
    input logic                          detect,
    input logic                          training,
    input logic                          dwell_open,
    input logic signed [           35:0] rate_bin,
    input acq_status_t                   status,
    input rx_state_e                     state,
    input logic                          verified,
    input code_rate_t                    handover,
    input logic                          pn_miss
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SEGMENT BUFFER
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_bank_rule :
    assert property (!(bank_we[bank] && replay_active && (replay_bank == 1'(bank))))
    else $error("segment buffer bank %0d written while it is replayed", bank);
  end

  a_pending_overflow :
  assert property (!(complete && pending && !replay_start))
  else $error("a segment completed while another was still waiting for the replay");

  // SEAMLESS REPLAY
  a_start_when_free :
  assert property (pending && (!replay_active || replay_end) |-> replay_start)
  else $error("a complete segment waited while the replay was free");

  a_back_to_back :
  assert property (replay_end && pending |=> replay_active)
  else $error("a cycle was lost between segments");

  // A used segment replays for exactly 16 M cycles without a gap
  logic [10:0] replay_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_cycles_q <= '0;
    end else if (replay_start) begin
      replay_cycles_q <= 11'd1;
    end else if (replay_active) begin
      replay_cycles_q <= replay_cycles_q + 1'b1;
    end
  end

  a_replay_length :
  assert property (replay_end && replay_used && !replay_start
                   |-> replay_cycles_q == 11'(AcqWays) * 11'(replay_len))
  else
    $error(
        "used segment replayed in %0d cycles, expected %0d", replay_cycles_q, AcqWays * replay_len
    );

  a_replay_continuous :
  assert property (replay_active && !replay_end |=> replay_active)
  else $error("the replay stopped inside a segment");

  // DRAIN
  a_drain_in_pass :
  assert property (!(drain_start && drain_busy))
  else $error("the lanes were still draining when the next pass ended");

  // SLEW HANDSHAKE
  a_slew_held :
  assert property (slew.valid && slew_busy |=> slew.valid && $stable(slew.count))
  else $error("slew request dropped or changed before it was accepted");

  a_slew_idle :
  assert property ($rose(slew.valid) |-> !slew_busy)
  else $error("slew requested while a slew is in progress");

  a_slew_nonzero :
  assert property (slew.valid |-> slew.count != '0)
  else $error("slew request of zero half-chips");

  a_slew_advance_bound :
  assert property (slew.valid && slew.advance |-> slew.count <= 13'(apd_acq_pkg::RecentreDepth))
  else $error("advance of %0d half-chips, more than a verify recentre", slew.count);

  // DWELL INTEGRITY
  // A slew or a bin change inside a dwell would mix two code alignments in its cells
  a_dwell_no_slew :
  assert property (dwell_open |-> !(slew.valid && !slew_busy))
  else $error("slew accepted while a dwell collects segments");

  a_dwell_bin_held :
  assert property (dwell_open && $past(dwell_open) |-> $stable(rate_bin))
  else $error("code-rate bin changed inside a dwell");

  // DETECTION
  a_no_training_detect :
  assert property (detect |-> !training)
  else $error("detection reported from a training dwell");

  a_detect_above_threshold :
  assert property (detect |-> status.peak_energy > status.threshold)
  else
    $error(
        "detection with the peak %0d not above the threshold %0d",
        status.peak_energy,
        status.threshold
    );

  // HANDOVER
  a_handover_with_verified :
  assert property (handover.valid == verified)
  else $error("code-rate handover pulse %0d with the verified pulse %0d", handover.valid, verified);

  a_bin_zero_after_handover :
  assert property (handover.valid ##1 (state != RxPnSearch) |-> (rate_bin == '0))
  else $error("code-rate bin %0d after the handover", rate_bin);

  // Outside a search the bin only ever changes to zero, at the handover
  rx_state_e          state_q;
  logic signed [35:0] rate_bin_q;
  logic               bin_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= RxIdle;
      rate_bin_q <= '0;
    end else begin
      state_q    <= state;
      rate_bin_q <= rate_bin;
    end
  end

  assign bin_moved = (state != RxPnSearch) && (state_q != RxPnSearch) && (rate_bin != rate_bin_q);

  a_bin_outside_search :
  assert property (bin_moved |-> (rate_bin == '0))
  else $error("code-rate bin changed to %0d outside a search", rate_bin);

  a_miss_pulse :
  assert property (pn_miss |=> !pn_miss)
  else $error("hold-in miss pulse longer than one cycle");

  a_miss_in_holdin :
  assert property (pn_miss |-> ($past(state) >= RxCodePullin))
  else $error("hold-in miss pulse outside hold-in");

  // COVER
  c_handover :
  cover property (handover.valid && (handover.rate != '0));

  c_miss :
  cover property (pn_miss);

  c_training_dwell :
  cover property (training && dwell_open);

  c_detect :
  cover property (detect);

  c_back_to_back_segments :
  cover property (replay_end && pending);

  c_delay_slew :
  cover property (slew.valid && !slew_busy && !slew.advance);

  c_recentre_advance :
  cover property (slew.valid && !slew_busy && slew.advance);

  c_block_slew :
  cover property (slew.valid && !slew_busy && (slew.count == 13'd4096));

  c_rate_bin_stepped :
  cover property (rate_bin != '0);

  c_search_wrap :
  cover property (status.wrap_count != '0);

endmodule

// Bound assertions of one energy lane.
module apd_acq_lane_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        energy_scale,
    input logic [ 4:0] scale_shift,
    input logic        energy_valid,
    input logic        energy_add,
    input logic        energy_odd,
    input logic [18:0] energy_value,
    input logic [31:0] cell_old_low,
    input logic [31:0] cell_old_high,
    input logic [31:0] cell_value
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The largest coherent sum is 64 x 7 in each part
  localparam logic [19:0] PowerMax = 20'd401408;

  logic [19:0] energy_max;
  logic [31:0] cell_old;
  logic [ 4:0] energy_shift;

  // The shift of the energy in the update stage is the one used a cycle earlier
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_shift <= '0;
    end else if (energy_scale) begin
      energy_shift <= scale_shift;
    end
  end

  assign energy_max = (energy_shift == '0) ? PowerMax
      : 20'((PowerMax + (20'd1 << (energy_shift - 1'b1))) >> energy_shift);
  assign cell_old = energy_odd ? cell_old_high : cell_old_low;

  a_energy_range :
  assert property (energy_valid |-> 20'(energy_value) <= energy_max)
  else $error("segment energy %0d above its bound %0d", energy_value, energy_max);

  a_cell_saturates :
  assert property (energy_valid && energy_add |=> cell_value >= $past(cell_old))
  else $error("cell wrapped from %0d to %0d", $past(cell_old), cell_value);

  a_cell_exact :
  assert property (energy_valid && energy_add |=> (cell_value == '1) || (cell_value == $past(
      cell_old
  ) + 32'($past(
      energy_value
  ))))
  else $error("cell %0d plus %0d gave %0d", $past(cell_old), $past(energy_value), cell_value);

endmodule

bind apd_acq apd_acq_checker u_acq_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .bank_we      (u_segment.bank_we),
    .replay_active(u_segment.replay_active_q),
    .replay_bank  (u_segment.replay_bank_q),
    .replay_start (u_segment.replay_start),
    .replay_end   (u_segment.replay_end),
    .replay_used  (u_segment.replay_tag_q.active),
    .replay_len   (u_segment.replay_len_q),
    .pending      (u_segment.pending_q),
    .complete     (u_segment.complete),
    .drain_busy   (u_energy.busy_q),
    .drain_start  (u_energy.corr_energy_drain.valid),
    .slew         (acq_codegen_slew),
    .slew_busy    (codegen_acq_slew_busy),
    .detect       (acq_supervisor_detect),
    .training     (ctrl_status_training),
    .dwell_open   (ctrl_dwell_open),
    .rate_bin     (acq_codegen_bin),
    .status       (acq_hostif_status),
    .state        (supervisor_acq_ctrl.state),
    .verified     (acq_supervisor_verified),
    .handover     (acq_dll_handover),
    .pn_miss      (acq_supervisor_pn_miss)
);

bind apd_acq_lane apd_acq_lane_checker u_lane_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .energy_scale (ctrl.scale),
    .scale_shift  (ctrl.shift),
    .energy_valid (ctrl.update),
    .energy_add   (!ctrl.load),
    .energy_odd   (ctrl.odd),
    .energy_value (energy_q),
    .cell_old_low (rd_data[31:0]),
    .cell_old_high(old_high_q),
    .cell_value   (cell_q)
);

// Segment length against the half-symbol length, at the top level where both settings are seen.
module apd_acq_rule_checker
  import apd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input rx_state_e                     state,
    input logic      [  SegLenWidth-1:0] seg_len,
    input logic      [HsymRateWidth-1:0] hsym_rate
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // |M - 2^32 / r| >= 0.05 is tested as 20 |M r - 2^32| >= r, with M clamped like the engine
  logic        [SegLenWidth-1:0] length;
  logic signed [           47:0] excess;
  logic        [           47:0] distance;

  always_comb begin
    length = seg_len;
    if (length < SegLenWidth'(SegLenMin)) length = SegLenWidth'(SegLenMin);
    if (length > SegLenWidth'(SegLenMax)) length = SegLenWidth'(SegLenMax);
    excess   = $signed(48'(length) * 48'(hsym_rate)) - $signed(48'(1) << 32);
    distance = excess < 0 ? 48'(-excess) : 48'(excess);
  end

  a_segment_not_frozen :
  assert property ((state == RxPnSearch) || (state == RxPnVerify) |-> distance * 48'd20 >= 48'(
      hsym_rate
  ))
  else
    $error(
        "M = %0d is within 0.05 sample of the half-symbol length (hsym_rate %0d)", length, hsym_rate
    );

endmodule

bind apd_top apd_acq_rule_checker u_acq_rule_checker (
    .clk      (clk),
    .rst_n    (chain_rst_n),
    .state    (supervisor_chain_ctrl.state),
    .seg_len  (hostif_acq_cfg.seg_len),
    .hsym_rate(hostif_symsync_cfg.hsym_rate)
);
