// Dwell sequencing, noise floor, thresholds, search, verify, bins and slews.
module apd_acq_ctrl
  import apd_pkg::*;
  import apd_acq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // The hold-in fields and the DTTL restart belong to other blocks
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_cfg_t                          hostif_acq_cfg,
    input  sup_ctrl_t                         supervisor_acq_ctrl,
    // Only the window is used here, the coast and Doppler fields belong to other blocks
    input  reacq_t                            supervisor_acq_reacq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              codegen_acq_slew_busy,
    input  logic                              handover_ctrl_busy,
    input  logic          [  AcqHypWidth-1:0] handover_ctrl_target,
    input  logic                              segment_ctrl_start,
    input  logic                              segment_ctrl_step,
    input  logic          [HalfChipWidth-1:0] segment_ctrl_phase,
    input  dwell_result_t                     energy_ctrl_result,
    output seg_offer_t                        ctrl_segment_offer,
    output logic                              ctrl_segment_abort,
    output logic          [    CellWidth-1:0] ctrl_energy_threshold,
    output window_t                           ctrl_energy_window,
    output logic          [    CellWidth-1:0] ctrl_holdin_threshold,
    output logic                              ctrl_holdin_active,
    output logic                              ctrl_holdin_start,
    output slew_t                             acq_codegen_slew,
    output logic                              acq_supervisor_detect,
    output logic                              acq_supervisor_verified,
    output logic                              acq_supervisor_verify_fail,
    output logic                              acq_supervisor_search_wrap,
    output logic                              ctrl_status_training,
    output logic                              ctrl_dwell_open,
    output acq_status_t                       ctrl_status,
    output dwell_info_t                       ctrl_handover_info
);

  typedef enum logic [1:0] {
    ModeIdle,
    ModeSearch,
    ModeVerify,
    ModeHoldin
  } mode_e;

  typedef enum logic [3:0] {
    CtrlIdle,
    CtrlArm,
    CtrlRun,
    CtrlWait,
    CtrlFloor,
    CtrlUpdate,
    CtrlDecide,
    CtrlVerifyCheck,
    CtrlSlewRequest,
    CtrlSlewWait,
    CtrlHold
  } ctrl_e;

  // MODE
  mode_e mode;
  mode_e mode_q;
  logic  restart;

  always_comb begin
    unique case (supervisor_acq_ctrl.state)
      RxPnSearch: mode = ModeSearch;
      RxPnVerify: mode = ModeVerify;
      RxCodePullin, RxCarrierSweep, RxCarrierVerify, RxCarrierTrack, RxSymbolSync, RxDataValid:
      mode = ModeHoldin;
      default: mode = ModeIdle;
    endcase
  end

  assign restart = (mode != mode_q) || supervisor_acq_ctrl.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= ModeIdle;
    end else begin
      mode_q <= mode;
    end
  end

  assign ctrl_holdin_active = (mode == ModeHoldin);
  assign ctrl_holdin_start = restart && (mode == ModeHoldin)
      && ((mode_q != ModeHoldin) || (supervisor_acq_ctrl.state == RxCodePullin));

  // CONFIGURATION AS USED BY A DWELL
  logic [     SegLenWidth-1:0] cfg_seg_len;
  logic [   DwellLenWidth-1:0] cfg_dwell_len;
  logic [     SegLenWidth-1:0] dwell_seg_len_q;
  logic [   DwellLenWidth-1:0] dwell_len_q;
  logic [EnergyShiftWidth-1:0] dwell_energy_shift_q;
  logic [ InputShiftWidth-1:0] dwell_input_shift_q;
  logic                        cfg_changed;

  always_comb begin
    cfg_seg_len = hostif_acq_cfg.seg_len;
    if (cfg_seg_len < SegLenWidth'(SegLenMin)) cfg_seg_len = SegLenWidth'(SegLenMin);
    if (cfg_seg_len > SegLenWidth'(SegLenMax)) cfg_seg_len = SegLenWidth'(SegLenMax);
    cfg_dwell_len = (hostif_acq_cfg.dwell_len == '0) ? DwellLenWidth'(1) : hostif_acq_cfg.dwell_len;
  end

  assign cfg_changed = (cfg_seg_len != dwell_seg_len_q) || (cfg_dwell_len != dwell_len_q)
      || (hostif_acq_cfg.energy_shift != dwell_energy_shift_q)
      || (hostif_acq_cfg.input_shift != dwell_input_shift_q);

  // STATE
  ctrl_e                             ctrl_q;
  logic                              dwell_start;
  logic          [DwellLenWidth-1:0] segment_count_q;
  logic          [ DwellIdWidth-1:0] dwell_id_q;
  logic                              training_pending_q;
  logic                              training_q;
  logic                              resume_q;
  logic                              slew_verified_q;
  logic                              slew_advance_q;
  logic          [    SlewWidth-1:0] slew_count_q;
  logic          [              4:0] verify_done_q;
  logic          [              4:0] verify_hits_q;
  logic          [  AcqHypWidth-1:0] centre_q;
  logic                              detect_q;
  /* verilator lint_off UNUSEDSIGNAL */
  dwell_result_t                     result_q;  // valid and dwell id are checked before the capture
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [    CellWidth-1:0] threshold_q;
  logic                              arm_open;
  logic                              bin_busy;

  // SLEW IN FLIGHT
  // A slew accepted in the cycle of a state change still runs in the code generator, so its
  // completion is tracked apart from the sequence. No dwell starts and no request is raised
  // before it ends.
  logic                              slew_accept;
  logic                              slew_flight_q;
  logic          [              1:0] slew_settle_q;
  logic                              slew_done;

  assign slew_accept = acq_codegen_slew.valid && !codegen_acq_slew_busy;
  assign slew_done   = slew_flight_q && (slew_settle_q == '0) && !codegen_acq_slew_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_flight_q <= 1'b0;
      slew_settle_q <= '0;
    end else if (slew_accept) begin
      slew_flight_q <= 1'b1;
      slew_settle_q <= 2'd2;
    end else if (slew_flight_q) begin
      if (slew_settle_q != '0) begin
        slew_settle_q <= slew_settle_q - 1'b1;
      end else if (!codegen_acq_slew_busy) begin
        slew_flight_q <= 1'b0;
      end
    end
  end

  // CODE PERIOD
  // The period in half-chips is the phase of the last step before the phase returns to 0. Only
  // a period of at most 4096 half-chips makes the verify window wrap, and the line fill
  // guarantees that such a period has been seen once before the first dwell.
  logic [HalfChipWidth-1:0] step_phase_q;
  logic                     period_short_q;
  logic [    AcqHypWidth:0] period_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_phase_q   <= '1;
      period_short_q <= 1'b0;
      period_q       <= '0;
    end else if (supervisor_acq_ctrl.state == RxIdle) begin
      step_phase_q   <= '1;
      period_short_q <= 1'b0;
    end else if (segment_ctrl_step) begin
      step_phase_q <= segment_ctrl_phase;
      if (segment_ctrl_phase == '0) begin
        period_short_q <= (step_phase_q < HalfChipWidth'(AcqHypotheses));
        period_q       <= (AcqHypWidth + 1)'(step_phase_q) + 1'b1;
      end
    end
  end

  // CODE LINE FILL
  // The code generator restarts its code in IDLE, so the line holds stale chips until 4096 new
  // half-chips have been stored. No dwell starts before that. An advance skips half-chips, but
  // only a verify recentre advances, and its window needs no more than RefillSteps new ones.
  logic [AcqHypWidth:0] line_fill_q;
  logic                 line_full;

  assign line_full = line_fill_q[AcqHypWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_fill_q <= '0;
    end else if (supervisor_acq_ctrl.state == RxIdle) begin
      line_fill_q <= '0;
    end else if (slew_accept && acq_codegen_slew.advance) begin
      line_fill_q <= (AcqHypWidth + 1)'(AcqHypotheses - RefillSteps);
    end else if (segment_ctrl_step && !line_full) begin
      line_fill_q <= line_fill_q + 1'b1;
    end
  end

  assign arm_open = (ctrl_q == CtrlArm) && line_full && !bin_busy;
  assign dwell_start = arm_open && !slew_flight_q && segment_ctrl_start;

  // SEGMENT OFFER
  always_comb begin
    ctrl_segment_offer                  = '0;
    ctrl_segment_offer.seg_len          = cfg_seg_len;
    ctrl_segment_offer.input_shift      = hostif_acq_cfg.input_shift;
    ctrl_segment_offer.tag.energy_shift = hostif_acq_cfg.energy_shift;
    ctrl_segment_offer.tag.verify       = (mode == ModeVerify);
    if (arm_open) begin
      ctrl_segment_offer.tag.active   = 1'b1;
      ctrl_segment_offer.tag.load     = 1'b1;
      ctrl_segment_offer.tag.last     = (cfg_dwell_len == DwellLenWidth'(1));
      ctrl_segment_offer.tag.dwell_id = dwell_id_q + 1'b1;
    end else if (ctrl_q == CtrlRun) begin
      ctrl_segment_offer.seg_len          = dwell_seg_len_q;
      ctrl_segment_offer.input_shift      = dwell_input_shift_q;
      ctrl_segment_offer.tag.energy_shift = dwell_energy_shift_q;
      ctrl_segment_offer.tag.active       = 1'b1;
      ctrl_segment_offer.tag.last         = (segment_count_q == dwell_len_q - 1'b1);
      ctrl_segment_offer.tag.dwell_id     = dwell_id_q;
    end
    ctrl_segment_offer.tag.seg_len = ctrl_segment_offer.seg_len;
  end

  assign ctrl_segment_abort = restart;

  // DWELL CONFIGURATION LATCH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_seg_len_q      <= SegLenWidth'(SegLenMin);
      dwell_len_q          <= DwellLenWidth'(1);
      dwell_energy_shift_q <= '0;
      dwell_input_shift_q  <= '0;
      training_q           <= 1'b0;
      dwell_id_q           <= '0;
    end else if (dwell_start) begin
      dwell_seg_len_q      <= cfg_seg_len;
      dwell_len_q          <= cfg_dwell_len;
      dwell_energy_shift_q <= hostif_acq_cfg.energy_shift;
      dwell_input_shift_q  <= hostif_acq_cfg.input_shift;
      training_q           <= training_pending_q || cfg_changed;
      dwell_id_q           <= dwell_id_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_count_q <= '0;
    end else if (dwell_start) begin
      segment_count_q <= DwellLenWidth'(1);
    end else if ((ctrl_q == CtrlRun) && segment_ctrl_start) begin
      segment_count_q <= segment_count_q + 1'b1;
    end
  end

  // NOISE FLOOR
  logic        [CellWidth-1:0] floor_q;
  logic        [CellWidth-1:0] mean;
  logic signed [  CellWidth:0] floor_diff;
  logic signed [  CellWidth:0] floor_step_q;

  assign mean = result_q.energy_sum[SumWidth-1:AcqHypWidth];
  assign floor_diff = $signed({1'b0, mean}) - $signed({1'b0, floor_q});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_step_q <= '0;
    end else if (ctrl_q == CtrlFloor) begin
      floor_step_q <= floor_diff >>> hostif_acq_cfg.floor_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_q  <= '0;
      detect_q <= 1'b0;
    end else if (ctrl_q == CtrlUpdate) begin
      floor_q  <= training_q ? mean : CellWidth'($signed({1'b0, floor_q}) + floor_step_q);
      detect_q <= !training_q && result_q.found && (result_q.peak > threshold_q);
    end
  end

  // THRESHOLD MULTIPLIER
  // Shift-and-add over 24 cycles. It computes the hold-in threshold in the background and is
  // restarted at each dwell start for the detection threshold, which the last segment needs
  // only 16 M cycles later. The Q8.8 hold-in multiple is aligned to Q8.16 on entry.
  localparam int unsigned MultWidth = ThreshMultWidth;
  localparam int unsigned ProductWidth = MultWidth + CellWidth;
  logic [             4:0] mult_count_q;
  logic                    mult_dwell_q;
  logic [   MultWidth-1:0] mult_operand_q;
  logic [   CellWidth-1:0] mult_floor_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductWidth-1:0] mult_acc_q;  // the top bit shifts out after the last step
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ProductWidth-1:0] mult_acc_next;
  logic [   CellWidth-1:0] mult_result;
  logic                    mult_done;
  logic [   CellWidth-1:0] holdin_threshold_q;

  assign mult_acc_next = {mult_acc_q[ProductWidth-2:0], 1'b0}
      + (mult_operand_q[MultWidth-1] ? ProductWidth'(mult_floor_q) : '0);
  assign mult_result = (mult_acc_next[ProductWidth-1:CellWidth+ThreshFracWidth] != '0) ? '1
      : mult_acc_next[CellWidth+ThreshFracWidth-1:ThreshFracWidth];
  assign mult_done = (mult_count_q == 5'(MultWidth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mult_count_q   <= '0;
      mult_dwell_q   <= 1'b0;
      mult_operand_q <= '0;
      mult_floor_q   <= '0;
      mult_acc_q     <= '0;
    end else if (dwell_start || (mult_count_q == '0)) begin
      mult_count_q <= 5'd1;
      mult_dwell_q <= dwell_start;
      mult_operand_q <= dwell_start ? hostif_acq_cfg.thresh_mult
          : {hostif_acq_cfg.holdin_mult, 8'd0};
      mult_floor_q <= floor_q;
      mult_acc_q <= '0;
    end else begin
      mult_count_q   <= mult_done ? '0 : mult_count_q + 1'b1;
      mult_operand_q <= {mult_operand_q[MultWidth-2:0], 1'b0};
      mult_acc_q     <= mult_acc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q        <= '0;
      holdin_threshold_q <= '0;
    end else if (mult_done && !dwell_start) begin
      if (mult_dwell_q) begin
        threshold_q <= mult_result;
      end else begin
        holdin_threshold_q <= mult_result;
      end
    end
  end

  assign ctrl_energy_threshold = threshold_q;
  assign ctrl_holdin_threshold = holdin_threshold_q;

  // VERIFY WINDOW
  // Hypotheses k and k + 2P are the same code phase, so a window that leaves the line at either
  // edge continues 2P half-chips inside it. A longer code has no such alias and the window is cut.
  window_t window_q;
  window_t window_next;

  always_comb begin
    for (int offset = 0; offset < WindowSize; offset++) begin
      logic signed [AcqHypWidth+1:0] candidate;
      candidate = $signed({2'b00, centre_q}) + (AcqHypWidth + 2)'(offset - VerifyWindow);
      window_next[offset].valid = 1'b1;
      window_next[offset].index = candidate[AcqHypWidth-1:0];
      if (candidate < 0) begin
        window_next[offset].valid = period_short_q;
        window_next[offset].index = AcqHypWidth'(candidate + $signed({1'b0, period_q}));
      end else if (candidate >= (AcqHypWidth + 2)'(AcqHypotheses)) begin
        window_next[offset].valid = period_short_q;
        window_next[offset].index = AcqHypWidth'(candidate - $signed({1'b0, period_q}));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (dwell_start) begin
      window_q <= window_next;
    end
  end

  assign ctrl_energy_window = window_q;

  // SEARCH POSITION AND CODE-RATE BIN
  localparam int unsigned BlockWidth = $bits(hostif_acq_cfg.code_blocks);

  logic        [   RateBinWidth-1:0] cfg_bin_count;
  logic        [     BlockWidth-1:0] cfg_blocks;
  logic        [   RateBinWidth-1:0] bin_q;
  logic        [     BlockWidth-1:0] block_q;
  logic signed [CodeOffsetWidth-1:0] bin_offset_q;
  logic                              bin_reset;
  logic                              position_advance;
  logic                              block_wrap;
  logic                              bin_wrap;
  logic                              bin_restart;
  logic                              bin_change;

  assign cfg_bin_count = (hostif_acq_cfg.bin_count == '0) ? RateBinWidth'(1)
      : hostif_acq_cfg.bin_count;
  assign cfg_blocks = (hostif_acq_cfg.code_blocks == '0) ? BlockWidth'(1)
      : hostif_acq_cfg.code_blocks;
  assign block_wrap = (block_q >= cfg_blocks - 1'b1);
  assign bin_wrap = block_wrap && (bin_q >= cfg_bin_count - 1'b1);
  assign bin_restart = bin_reset || (position_advance && bin_wrap);
  assign bin_change = position_advance && block_wrap && !bin_wrap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_q   <= '0;
      block_q <= '0;
    end else if (bin_restart) begin
      bin_q   <= '0;
      block_q <= '0;
    end else if (bin_change) begin
      bin_q   <= bin_q + 1'b1;
      block_q <= '0;
    end else if (position_advance) begin
      block_q <= block_q + 1'b1;
    end
  end

  // BIN OFFSET
  // Bin n runs at +k or -k times bin_step (k = ceil(n / 2), plus for odd n), with the step taken
  // in the cycle of the bin change. The product is formed by radix-4 shift and add, most
  // significant digit first, and written three cycles later. No dwell starts before that.
  localparam int unsigned BinDigits = RateBinWidth / 2;
  localparam int unsigned BinDigitWidth = $clog2(BinDigits + 1);
  localparam int unsigned BinProductWidth = CodeOffsetWidth + RateBinWidth;

  logic        [  BinDigitWidth-1:0] bin_digits_q;  // digits still to add
  logic        [   RateBinWidth-1:0] bin_factor_q;
  logic signed [BinProductWidth-1:0] bin_operand_q;
  logic signed [BinProductWidth-1:0] bin_triple_q;
  logic signed [BinProductWidth-1:0] bin_product_q;
  logic signed [BinProductWidth-1:0] bin_multiple;
  logic signed [BinProductWidth-1:0] bin_sum;
  logic        [     RateBinWidth:0] bin_sum_top;
  logic signed [CodeOffsetWidth-1:0] bin_offset_next;
  logic signed [BinProductWidth-1:0] cfg_bin_step;

  assign bin_busy = (bin_digits_q != '0);
  assign cfg_bin_step = BinProductWidth'($signed(hostif_acq_cfg.bin_step));

  // The first digit is at most 1 (n <= 62), so it never needs the triple formed in that cycle
  always_comb begin
    unique case (bin_factor_q[RateBinWidth-1-:2])
      2'd0:    bin_multiple = '0;
      2'd1:    bin_multiple = bin_operand_q;
      2'd2:    bin_multiple = bin_operand_q <<< 1;
      default: bin_multiple = bin_triple_q;
    endcase
    bin_sum = (bin_product_q <<< 2) + bin_multiple;
    bin_sum_top = bin_sum[BinProductWidth-1:CodeOffsetWidth-1];
    if ((bin_sum_top != '0) && (bin_sum_top != '1)) begin
      bin_offset_next = bin_sum[BinProductWidth-1] ? {1'b1, {(CodeOffsetWidth - 1) {1'b0}}}
          : {1'b0, {(CodeOffsetWidth - 1) {1'b1}}};
    end else begin
      bin_offset_next = bin_sum[CodeOffsetWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_digits_q  <= '0;
      bin_factor_q  <= '0;
      bin_operand_q <= '0;
      bin_triple_q  <= '0;
      bin_product_q <= '0;
      bin_offset_q  <= '0;
    end else if (bin_restart) begin
      bin_digits_q <= '0;
      bin_offset_q <= '0;
    end else if (bin_change) begin
      bin_digits_q  <= BinDigitWidth'(BinDigits);
      bin_factor_q  <= (bin_q >> 1) + 1'b1;
      bin_operand_q <= bin_q[0] ? -cfg_bin_step : cfg_bin_step;
      bin_product_q <= '0;
    end else if (restart && (mode != ModeSearch)) begin
      // Outside a search the offset only ever changes to zero, so a leave drops the new one
      bin_digits_q <= '0;
    end else if (bin_busy) begin
      bin_digits_q  <= bin_digits_q - 1'b1;
      bin_factor_q  <= bin_factor_q << 2;
      bin_product_q <= bin_sum;
      if (bin_digits_q == BinDigitWidth'(BinDigits)) begin
        bin_triple_q <= bin_operand_q + (bin_operand_q <<< 1);
      end
      if (bin_digits_q == BinDigitWidth'(1)) begin
        bin_offset_q <= bin_offset_next;
      end
    end
  end

  // VERIFY RECENTRE
  // A code longer than the line has no alias of a hypothesis next to an edge, so a centre near an
  // edge is moved RecentreDepth half-chips inside it before the next verify dwell. The slew is kept
  // short because the peak goes on drifting while it runs.
  logic                   recentre;
  logic                   recentre_advance;
  logic [AcqHypWidth-1:0] recentre_target;
  logic [AcqHypWidth-1:0] recentre_count;

  assign recentre = !period_short_q && ((centre_q < AcqHypWidth'(RecentreGuard))
      || (centre_q > AcqHypWidth'(AcqHypotheses - 1 - RecentreGuard)));
  assign recentre_advance = (centre_q < AcqHypWidth'(RecentreGuard));
  assign recentre_target = recentre_advance ? AcqHypWidth'(RecentreDepth)
      : AcqHypWidth'(AcqHypotheses - 1 - RecentreDepth);
  assign recentre_count = recentre_advance ? recentre_target - centre_q : centre_q - recentre_target;

  // A search that resumes after a failed verify takes back the net delay of the recentres, so
  // that its blocks stay on the 4096-half-chip grid. A net advance only repeats a few hypotheses.
  logic signed [AcqHypWidth+1:0] recentre_offset_q;
  logic        [  SlewWidth-1:0] resume_slew;

  assign resume_slew = (recentre_offset_q > 0)
      ? SlewWidth'(BlockSlew) - SlewWidth'(recentre_offset_q) : SlewWidth'(BlockSlew);

  // FAST VERIFY WINDOW
  // A verify after fast reacquisition counts a crossing only while the centre stays within the
  // programmed window of the stored code phase. The centre moves by the offset of the peak inside
  // the five-hypothesis window, so recentres and aliases do not change the distance.
  localparam int unsigned DriftWidth = ReacqWindowWidth + 2;

  logic                         fast_q;
  logic signed [DriftWidth-1:0] drift_q;
  logic signed [DriftWidth-1:0] drift_next;
  logic signed [DriftWidth-1:0] drift_magnitude;
  logic                         verify_hit;

  always_comb begin
    drift_next = drift_q;
    for (int offset = 0; offset < WindowSize; offset++) begin
      if (window_q[offset].valid && (window_q[offset].index == result_q.index)) begin
        drift_next = drift_q + DriftWidth'(offset - VerifyWindow);
      end
    end
    drift_magnitude = (drift_next < 0) ? -drift_next : drift_next;
  end

  assign verify_hit = detect_q && (!fast_q || (drift_magnitude <= $signed(
      {2'b00, supervisor_acq_reacq.window}
  )));

  // CONTROL SEQUENCE
  logic verify_pass;
  logic verify_fail;
  logic event_detect;
  logic event_verified;
  logic event_verify_fail;
  logic event_search_wrap;

  assign verify_pass = (verify_hits_q >= 5'(hostif_acq_cfg.verify_a));
  assign verify_fail = (verify_hits_q + 5'(hostif_acq_cfg.verify_b))
      < (5'(hostif_acq_cfg.verify_a) + verify_done_q);

  always_comb begin
    bin_reset         = 1'b0;
    position_advance  = 1'b0;
    event_detect      = 1'b0;
    event_verified    = 1'b0;
    event_verify_fail = 1'b0;
    event_search_wrap = 1'b0;
    if (restart) begin
      bin_reset        = (mode == ModeSearch) && !resume_q;
      position_advance = (mode == ModeSearch) && resume_q;
    end else if ((ctrl_q == CtrlDecide) && (mode == ModeSearch) && !training_q && !detect_q) begin
      position_advance = 1'b1;
    end
    if (!restart && (ctrl_q == CtrlDecide) && (mode == ModeSearch) && !training_q) begin
      event_detect = detect_q;
    end
    if (position_advance && bin_wrap) begin
      event_search_wrap = 1'b1;
    end
    if (!restart && (ctrl_q == CtrlVerifyCheck)) begin
      event_verified    = verify_pass && !handover_ctrl_busy && (handover_ctrl_target == '0);
      event_verify_fail = !verify_pass && verify_fail;
    end
    if (!restart && (ctrl_q == CtrlSlewWait) && slew_done) begin
      event_verified = slew_verified_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q            <= CtrlIdle;
      resume_q          <= 1'b0;
      slew_verified_q   <= 1'b0;
      slew_advance_q    <= 1'b0;
      slew_count_q      <= '0;
      recentre_offset_q <= '0;
      fast_q            <= 1'b0;
      drift_q           <= '0;
      verify_done_q     <= '0;
      verify_hits_q     <= '0;
      centre_q          <= '0;
    end else if (restart) begin
      unique case (mode)
        ModeSearch: begin
          resume_q <= 1'b0;
          slew_verified_q <= 1'b0;
          slew_advance_q <= 1'b0;
          slew_count_q <= resume_slew;
          recentre_offset_q <= '0;
          ctrl_q <= (resume_q && (cfg_blocks > BlockWidth'(1)) && (resume_slew != '0))
              ? CtrlSlewRequest : CtrlArm;
        end
        ModeVerify: begin
          verify_done_q <= '0;
          verify_hits_q <= '0;
          recentre_offset_q <= '0;
          fast_q <= supervisor_acq_ctrl.fast_reacq;
          drift_q <= '0;
          if (supervisor_acq_ctrl.fast_reacq) begin
            centre_q <= '0;
          end
          ctrl_q <= CtrlVerifyCheck;
        end
        ModeIdle: begin
          resume_q <= 1'b0;
          recentre_offset_q <= '0;
          ctrl_q <= CtrlIdle;
        end
        default: ctrl_q <= CtrlIdle;
      endcase
    end else begin
      unique case (ctrl_q)
        CtrlArm: begin
          if (dwell_start) begin
            ctrl_q <= (cfg_dwell_len == DwellLenWidth'(1)) ? CtrlWait : CtrlRun;
          end
        end
        CtrlRun: begin
          if (segment_ctrl_start && (segment_count_q == dwell_len_q - 1'b1)) begin
            ctrl_q <= CtrlWait;
          end
        end
        CtrlWait: begin
          if (energy_ctrl_result.valid && (energy_ctrl_result.dwell_id == dwell_id_q)) begin
            ctrl_q <= CtrlFloor;
          end
        end
        CtrlFloor:  ctrl_q <= CtrlUpdate;
        CtrlUpdate: ctrl_q <= CtrlDecide;
        CtrlDecide: begin
          if (training_q) begin
            ctrl_q <= CtrlArm;
          end else if (mode == ModeSearch) begin
            if (detect_q) begin
              centre_q <= result_q.index;
              ctrl_q   <= CtrlHold;
            end else begin
              slew_verified_q <= 1'b0;
              slew_advance_q  <= 1'b0;
              slew_count_q    <= SlewWidth'(BlockSlew);
              ctrl_q          <= (cfg_blocks > BlockWidth'(1)) ? CtrlSlewRequest : CtrlArm;
            end
          end else begin
            verify_done_q <= verify_done_q + 1'b1;
            if (verify_hit) begin
              verify_hits_q <= verify_hits_q + 1'b1;
              centre_q      <= result_q.index;
              drift_q       <= drift_next;
            end
            ctrl_q <= CtrlVerifyCheck;
          end
        end
        CtrlVerifyCheck: begin
          if (verify_pass) begin
            if (!handover_ctrl_busy) begin
              slew_verified_q <= 1'b1;
              slew_advance_q  <= 1'b0;
              slew_count_q    <= SlewWidth'(handover_ctrl_target);
              ctrl_q          <= (handover_ctrl_target == '0) ? CtrlHold : CtrlSlewRequest;
            end
          end else if (verify_fail) begin
            resume_q <= !fast_q;
            ctrl_q   <= CtrlHold;
          end else if (recentre) begin
            slew_verified_q <= 1'b0;
            slew_advance_q  <= recentre_advance;
            slew_count_q    <= SlewWidth'(recentre_count);
            centre_q        <= recentre_target;
            ctrl_q          <= CtrlSlewRequest;
            if (recentre_advance) begin
              recentre_offset_q <= recentre_offset_q - (AcqHypWidth + 2)'(recentre_count);
            end else begin
              recentre_offset_q <= recentre_offset_q + (AcqHypWidth + 2)'(recentre_count);
            end
          end else begin
            ctrl_q <= CtrlArm;
          end
        end
        CtrlSlewRequest: begin
          if (slew_accept) begin
            ctrl_q <= CtrlSlewWait;
          end
        end
        CtrlSlewWait: begin
          if (slew_done) begin
            ctrl_q <= slew_verified_q ? CtrlHold : CtrlArm;
          end
        end
        default:    ;
      endcase
    end
  end

  // RESULT CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if ((ctrl_q == CtrlWait) && energy_ctrl_result.valid
                 && (energy_ctrl_result.dwell_id == dwell_id_q)) begin
      result_q <= energy_ctrl_result;
    end
  end

  // TRAINING REQUEST
  // A changed setting is held as a request from the dwell start that sees it, because an
  // abandoned dwell has already latched the new value and the next start would not see it again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      training_pending_q <= 1'b1;
    end else if (supervisor_acq_ctrl.state == RxIdle) begin
      training_pending_q <= 1'b1;
    end else if (dwell_start && cfg_changed) begin
      training_pending_q <= 1'b1;
    end else if (!restart && (ctrl_q == CtrlDecide) && training_q) begin
      training_pending_q <= 1'b0;
    end
  end

  // SLEW REQUEST
  always_comb begin
    acq_codegen_slew         = '0;
    acq_codegen_slew.valid   = (ctrl_q == CtrlSlewRequest) && !slew_flight_q;
    acq_codegen_slew.advance = slew_advance_q;
    acq_codegen_slew.count   = slew_count_q;
  end

  // EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_supervisor_detect      <= 1'b0;
      acq_supervisor_verified    <= 1'b0;
      acq_supervisor_verify_fail <= 1'b0;
      acq_supervisor_search_wrap <= 1'b0;
    end else begin
      acq_supervisor_detect      <= event_detect;
      acq_supervisor_verified    <= event_verified;
      acq_supervisor_verify_fail <= event_verify_fail;
      acq_supervisor_search_wrap <= event_search_wrap;
    end
  end

  // STATUS
  logic [15:0] dwell_count_q;
  logic [15:0] detect_count_q;
  logic [15:0] wrap_count_q;
  logic        dwell_decided;

  assign dwell_decided = !restart && (ctrl_q == CtrlDecide);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_count_q  <= '0;
      detect_count_q <= '0;
    end else if (dwell_decided) begin
      if (dwell_count_q != '1) begin
        dwell_count_q <= dwell_count_q + 1'b1;
      end
      if (event_detect && (detect_count_q != '1)) begin
        detect_count_q <= detect_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_count_q <= '0;
    end else if (event_search_wrap && (wrap_count_q != '1)) begin
      wrap_count_q <= wrap_count_q + 1'b1;
    end
  end

  always_comb begin
    ctrl_status              = '0;
    ctrl_status.peak_index   = result_q.index;
    ctrl_status.peak_energy  = result_q.peak;
    ctrl_status.noise_floor  = floor_q;
    ctrl_status.threshold    = threshold_q;
    ctrl_status.cross_count  = result_q.crossings;
    ctrl_status.dwell_count  = dwell_count_q;
    ctrl_status.detect_count = detect_count_q;
    ctrl_status.bin          = bin_q;
    ctrl_status.wrap_count   = wrap_count_q;
  end

  // HANDOVER INFORMATION
  // A maximum on the first or last window hypothesis, or on a line edge without an alias, has
  // no neighbour on one side and gives no position.
  logic window_edge;
  logic line_edge;

  assign window_edge = (window_q[0].valid && (window_q[0].index == result_q.index))
      || (window_q[WindowSize-1].valid && (window_q[WindowSize-1].index == result_q.index));
  assign line_edge = !period_short_q
      && ((result_q.index == '0) || (result_q.index == AcqHypWidth'(AcqHypotheses - 1)));

  always_comb begin
    ctrl_handover_info              = '0;
    ctrl_handover_info.dwell_start  = dwell_start;
    ctrl_handover_info.decide       = dwell_decided && !training_q;
    ctrl_handover_info.verify       = (mode == ModeVerify);
    ctrl_handover_info.index        = result_q.index;
    ctrl_handover_info.seg_len      = dwell_seg_len_q;
    ctrl_handover_info.dwell_len    = dwell_len_q;
    ctrl_handover_info.period_short = period_short_q;
    ctrl_handover_info.period       = period_q;
    ctrl_handover_info.bin          = bin_offset_q;
    ctrl_handover_info.pass         = !restart && (ctrl_q == CtrlVerifyCheck) && verify_pass;
    ctrl_handover_info.centre       = centre_q;
    if (mode == ModeVerify) begin
      ctrl_handover_info.position = verify_hit && !window_edge;
    end else begin
      ctrl_handover_info.position = detect_q && !line_edge;
    end
  end

  assign ctrl_status_training = training_q;
  assign ctrl_dwell_open = !restart && ((ctrl_q == CtrlRun) || (ctrl_q == CtrlWait));

endmodule
