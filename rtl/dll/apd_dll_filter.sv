// Second-order code loop filter with carrier aiding and settle detection.
module apd_dll_filter
  import apd_pkg::*;
  import apd_dll_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              mode_filter_off,
    input  logic                              mode_filter_verify,
    input  logic                              mode_filter_track,
    input  logic                              timer_filter_close,
    input  logic                              timer_filter_commit,
    input  dll_cfg_t                          hostif_filter_cfg,
    input  code_rate_t                        acq_filter_handover,
    input  logic signed [   DopplerWidth-1:0] carrier_filter_doppler,
    input  logic signed [      DiscWidth-1:0] disc_filter_value_q,
    input  logic                              disc_filter_done_q,
    output logic signed [CodeOffsetWidth-1:0] filter_codegen_loop_q,
    output logic signed [CodeOffsetWidth-1:0] filter_codegen_aid_q,
    output logic                              filter_supervisor_settled_q,
    output dll_status_t                       filter_hostif_status_q
);

  localparam int unsigned HalfWidth = SumWidth / 2;
  localparam int unsigned MulStepWidth = 5;
  localparam int unsigned SeqWidth = 4;
  localparam int unsigned HoldWidth = HoldShiftMax + 2;  // wide start and hold
  localparam int unsigned HoldShiftWidth = $clog2(HoldShiftMax + 1);
  localparam int unsigned WideUnitWidth = (1 << PullWideWidth) - 2;
  localparam int unsigned ShiftWidth = GainShiftWidth + 1;
  localparam logic signed [SumWidth-1:0] IntegMax = SumWidth'({1'b0, {(IntegWidth - 1) {1'b1}}});
  localparam logic signed [SumWidth-1:0] IntegMin = -SumWidth'({1'b1, {(IntegWidth - 1) {1'b0}}});
  localparam logic signed [ProductWidth-1:0] OutMax = ProductWidth'({
    1'b0, {(CodeOffsetWidth - 1) {1'b1}}
  });
  localparam logic signed [ProductWidth-1:0] OutMin = -ProductWidth'({
    1'b1, {(CodeOffsetWidth - 1) {1'b0}}
  });

  // UPDATE STATE
  logic                              track_q;
  logic                              primed_q;
  logic signed [DopplerSumWidth-1:0] doppler_sum_q;
  logic signed [     IntegWidth-1:0] integ_q;
  logic                              engaged_q;
  logic signed [   DopplerWidth-1:0] reference_q;
  logic signed [    SmoothWidth-1:0] smooth_q;
  logic        [                7:0] settle_count_q;
  logic        [      HoldWidth-1:0] hold_count_q;  // updates since the off mode
  logic        [    LadderWidth-1:0] ladder_count_q;
  logic                              narrow_q;
  logic        [     ShiftWidth-1:0] kp_gear_q;
  logic        [     ShiftWidth-1:0] ki_gear_q;

  // WORKING REGISTERS
  logic        [       SeqWidth-1:0] seq_q;
  logic signed [       SumWidth-1:0] sum_q;
  logic signed [       SumWidth-1:0] addend_q;
  logic                              carry_q;
  logic signed [     IntegWidth-1:0] integ_next_q;
  logic signed [CodeOffsetWidth-1:0] loop_next_q;
  logic signed [    SmoothWidth-1:0] smooth_next_q;
  logic        [   MulStepWidth-1:0] mul_step_q;
  logic signed [       DeltaWidth:0] mul_high_q;
  logic        [  AidRatioWidth-1:0] mul_low_q;
  logic signed [     DeltaWidth-1:0] delta_q;

  logic                              fold;
  logic        [     ShiftWidth-1:0] kp_shift;
  logic        [     ShiftWidth-1:0] ki_shift;
  logic signed [       SumWidth-1:0] disc_wide;
  logic        [        HalfWidth:0] low_sum;
  logic        [      HalfWidth-1:0] high_sum;
  logic signed [       SumWidth-1:0] integ_sat;
  logic signed [       SumWidth-1:0] loop_wide;
  logic signed [       DeltaWidth:0] mul_sum;
  logic signed [   ProductWidth-1:0] product;
  logic signed [   ProductWidth-1:0] aid_wide;
  logic signed [CodeOffsetWidth-1:0] aid_next;
  logic signed [    SmoothWidth-1:0] smooth_next;
  logic signed [DopplerSumWidth-1:0] doppler_sum_next;
  logic signed [   DopplerWidth-1:0] doppler_mean_next;
  logic signed [   DopplerWidth-1:0] doppler_mean;
  logic signed [    SmoothWidth-1:0] smooth_mean;
  logic        [    SmoothWidth-1:0] smooth_magnitude;
  logic                              quiet;
  logic        [   GainShiftWidth:0] hold_top;
  logic        [   GainShiftWidth:0] hold_diff;
  logic        [ HoldShiftWidth-1:0] hold_shift;
  logic                              hold_done;
  logic        [    LadderWidth-1:0] ladder_units;
  logic        [      LadderWidth:0] ladder_mark;
  logic        [      GearWidth-1:0] gear;
  logic        [ GainShiftWidth+1:0] kp_floor;
  logic        [ GainShiftWidth+1:0] ki_floor;
  logic        [ GainShiftWidth-1:0] kp_gear;
  logic        [ GainShiftWidth-1:0] ki_gear;
  logic                              wide_on;
  logic        [      HoldWidth-1:0] hold_len;
  logic        [      HoldWidth-1:0] hold_end;
  logic                              wide;
  logic        [ HoldShiftWidth-1:0] wide_shift;
  logic        [  WideUnitWidth-1:0] wide_units;
  logic        [  PullWideWidth-1:0] wide_gear;
  logic        [ GainShiftWidth+2:0] ki_wide_full;
  logic        [     ShiftWidth-1:0] kp_wide;
  logic        [     ShiftWidth-1:0] ki_wide;
  logic        [     ShiftWidth-1:0] kp_close;
  logic        [     ShiftWidth-1:0] ki_close;
  logic                              load;
  logic                              loaded_q;
  logic                              keep;
  logic signed [     IntegWidth-1:0] handover_integ;
  logic                              unused_cfg;

  assign unused_cfg = ^hostif_filter_cfg.corr_shift;

  // GEAR HOLD
  // Narrowing waits for the end of the wide start and then four slow-pole time
  // constants of the pull-in loop, because the rate still held in the wide
  // proportional term is lost when K1 drops.
  assign hold_top = (GainShiftWidth + 1)'(hostif_filter_cfg.pull_kp_shift) + (GainShiftWidth + 1)'(HoldMargin);
  assign hold_diff = hold_top - (GainShiftWidth + 1)'(hostif_filter_cfg.pull_ki_shift);
  assign hold_shift = (hold_top <= (GainShiftWidth + 1)'(hostif_filter_cfg.pull_ki_shift)) ? '0
                    : (hold_diff > (GainShiftWidth + 1)'(HoldShiftMax)) ? HoldShiftWidth'(HoldShiftMax)
                    : HoldShiftWidth'(hold_diff);
  assign wide_on = hostif_filter_cfg.pull_wide != '0;
  assign hold_len = HoldWidth'(1) << hold_shift;
  assign hold_end = wide_on ? hold_len << 1 : hold_len;
  assign hold_done = hold_count_q >= hold_end;

  // WIDE START
  // The first updates after the off mode use pull_wide gears above the pull
  // gains, widest first, so that the rate left by a neighbouring acquisition
  // bin is taken up before the pull gains must hold it. The wide start lasts
  // one hold length, and each gear takes half of what is left of it.
  assign wide = wide_on & (hold_count_q < hold_len);
  assign wide_shift = (hold_shift >= HoldShiftWidth'(hostif_filter_cfg.pull_wide)) ?
      hold_shift + 1'b1 - HoldShiftWidth'(hostif_filter_cfg.pull_wide) : '0;
  assign wide_units = WideUnitWidth'(hold_count_q >> wide_shift);

  always_comb begin
    wide_gear = hostif_filter_cfg.pull_wide;
    for (int bit_index = 0; bit_index < WideUnitWidth; bit_index++) begin
      if (wide_units[bit_index])
        wide_gear = hostif_filter_cfg.pull_wide - PullWideWidth'(bit_index + 1);
    end
  end

  // Wide shifts may pass the register range. The integral shift stops at
  // WideShiftMax, which keeps D * 2^shift plus the integrator inside the adder.
  assign ki_wide_full = (GainShiftWidth + 3)'(hostif_filter_cfg.pull_ki_shift) +
      ((GainShiftWidth + 3)'(wide_gear) << 1) - 1'b1;
  assign kp_wide = ShiftWidth'(hostif_filter_cfg.pull_kp_shift) + ShiftWidth'(wide_gear);
  assign ki_wide = (ki_wide_full > (GainShiftWidth + 3)'(WideShiftMax)) ? ShiftWidth'(WideShiftMax)
                 : ShiftWidth'(ki_wide_full);

  // GEAR LADDER
  // After the hold, track mode narrows one gear at a time, each gear halving K1
  // at constant damping and lasting twice as long as the one before. A single
  // step to the track gains would freeze the rate noise of the wide integrator
  // into a loop eleven times slower.
  assign ladder_units = ladder_count_q >> hold_shift;
  assign ladder_mark = {1'b0, ladder_units} + (LadderWidth + 1)'(2);

  always_comb begin
    gear = '0;
    for (int bit_index = 1; bit_index <= LadderWidth; bit_index++) begin
      if (ladder_mark[bit_index]) gear = GearWidth'(bit_index);
    end
  end

  assign kp_floor = (GainShiftWidth + 2)'(hostif_filter_cfg.track_kp_shift) + (GainShiftWidth + 2)'(gear);
  assign ki_floor = (GainShiftWidth + 2)'(hostif_filter_cfg.track_ki_shift) +
      ((GainShiftWidth + 2)'(gear) << 1);
  assign kp_gear = ((GainShiftWidth + 2)'(hostif_filter_cfg.pull_kp_shift) > kp_floor) ?
      hostif_filter_cfg.pull_kp_shift - GainShiftWidth'(gear) : hostif_filter_cfg.track_kp_shift;
  assign ki_gear = ((GainShiftWidth + 2)'(hostif_filter_cfg.pull_ki_shift) > ki_floor) ?
      hostif_filter_cfg.pull_ki_shift - (GainShiftWidth'(gear) << 1) : hostif_filter_cfg.track_ki_shift;

  // CLOSE
  always_comb begin
    if (wide) begin
      kp_close = kp_wide;
      ki_close = ki_wide;
    end else if (mode_filter_track & hold_done) begin
      kp_close = ShiftWidth'(kp_gear);
      ki_close = ShiftWidth'(ki_gear);
    end else begin
      kp_close = ShiftWidth'(hostif_filter_cfg.pull_kp_shift);
      ki_close = ShiftWidth'(hostif_filter_cfg.pull_ki_shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q   <= 1'b0;
      narrow_q  <= 1'b0;
      kp_gear_q <= '0;
      ki_gear_q <= '0;
    end else if (timer_filter_close) begin
      track_q   <= mode_filter_track;
      narrow_q  <= mode_filter_track & hold_done;
      kp_gear_q <= kp_close;
      ki_gear_q <= ki_close;
    end
  end

  // DOPPLER MEAN
  // A single Doppler word carries the carrier loop's proportional noise (kHz rms near 48 dB-Hz),
  // so the reference and the aiding term both use this average. The first update primes it.
  assign doppler_sum_next = primed_q ?
      doppler_sum_q + DopplerSumWidth'(carrier_filter_doppler) - (doppler_sum_q >>> DopplerMeanShift)
      : DopplerSumWidth'(carrier_filter_doppler) <<< DopplerMeanShift;
  assign doppler_mean_next = DopplerWidth'(doppler_sum_next >>> DopplerMeanShift);
  assign doppler_mean = DopplerWidth'(doppler_sum_q >>> DopplerMeanShift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q      <= 1'b0;
      doppler_sum_q <= '0;
    end else if (mode_filter_off) begin
      primed_q      <= 1'b0;
      doppler_sum_q <= '0;
    end else if (timer_filter_close) begin
      primed_q      <= 1'b1;
      doppler_sum_q <= doppler_sum_next;
    end
  end

  // AIDING PRODUCT
  // A right-shifting shift-add multiplier keeps the adder at 34 bits.
  assign mul_sum = mul_low_q[0] ? mul_high_q + (DeltaWidth + 1)'(delta_q) : mul_high_q;
  assign product = {mul_high_q[DeltaWidth-1:0], mul_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_q    <= '0;
      mul_step_q <= '0;
      mul_high_q <= '0;
      mul_low_q  <= '0;
    end else if (mode_filter_off) begin
      mul_step_q <= '0;
    end else if (timer_filter_close) begin
      delta_q    <= DeltaWidth'(doppler_mean_next) - DeltaWidth'(reference_q);
      mul_high_q <= '0;
      mul_low_q  <= hostif_filter_cfg.aid_ratio;
      mul_step_q <= MulStepWidth'(AidRatioWidth);
    end else if (mul_step_q != '0) begin
      mul_high_q <= mul_sum >>> 1;
      mul_low_q  <= {mul_sum[0], mul_low_q[AidRatioWidth-1:1]};
      mul_step_q <= mul_step_q - 1'b1;
    end
  end

  assign aid_wide = product >>> AidShift;
  assign aid_next = (aid_wide > OutMax) ? CodeOffsetWidth'(OutMax)
                  : (aid_wide < OutMin) ? CodeOffsetWidth'(OutMin) : CodeOffsetWidth'(aid_wide);

  // LOOP FILTER SEQUENCE
  assign fold = engaged_q & ~track_q;
  assign kp_shift = kp_gear_q;
  assign ki_shift = ki_gear_q;
  assign disc_wide = SumWidth'(disc_filter_value_q);
  assign low_sum = {1'b0, sum_q[HalfWidth-1:0]} + {1'b0, addend_q[HalfWidth-1:0]};
  assign high_sum  = sum_q[SumWidth-1:HalfWidth] + addend_q[SumWidth-1:HalfWidth] + HalfWidth'(carry_q);
  assign integ_sat = (sum_q > IntegMax) ? IntegMax : (sum_q < IntegMin) ? IntegMin : sum_q;
  assign loop_wide = sum_q >>> IntegFracBits;

  // Steps: load, add the fold, add the integral term, saturate, add the
  // proportional term, saturate. Each add takes a low and a high cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q        <= '0;
      sum_q        <= '0;
      addend_q     <= '0;
      carry_q      <= 1'b0;
      integ_next_q <= '0;
      loop_next_q  <= '0;
    end else if (mode_filter_off) begin
      seq_q <= '0;
    end else if (disc_filter_done_q) begin
      seq_q    <= SeqWidth'(1);
      sum_q    <= SumWidth'(integ_q);
      addend_q <= fold ? SumWidth'(filter_codegen_aid_q) <<< IntegFracBits : '0;
    end else if (seq_q != '0) begin
      seq_q <= (seq_q == SeqWidth'(8)) ? '0 : seq_q + 1'b1;
      unique case (seq_q)
        SeqWidth'(1), SeqWidth'(3), SeqWidth'(6): begin
          sum_q[HalfWidth-1:0] <= low_sum[HalfWidth-1:0];
          carry_q              <= low_sum[HalfWidth];
        end
        SeqWidth'(2): begin
          sum_q[SumWidth-1:HalfWidth] <= high_sum;
          addend_q                    <= disc_wide <<< ki_shift;
        end
        SeqWidth'(4): begin
          sum_q[SumWidth-1:HalfWidth] <= high_sum;
        end
        SeqWidth'(5): begin
          integ_next_q <= IntegWidth'(integ_sat);
          sum_q        <= integ_sat;
          addend_q     <= disc_wide <<< kp_shift;
        end
        SeqWidth'(7): begin
          sum_q[SumWidth-1:HalfWidth] <= high_sum;
        end
        default: begin
          if (loop_wide > SumWidth'(OutMax)) loop_next_q <= CodeOffsetWidth'(OutMax);
          else if (loop_wide < SumWidth'(OutMin)) loop_next_q <= CodeOffsetWidth'(OutMin);
          else loop_next_q <= CodeOffsetWidth'(loop_wide);
        end
      endcase
    end
  end

  // SETTLE DETECTOR
  assign smooth_next = smooth_q + SmoothWidth'(disc_filter_value_q) - (smooth_q >>> SmoothShift);
  assign smooth_mean = smooth_next_q >>> SmoothShift;
  assign smooth_magnitude = smooth_mean[SmoothWidth-1] ? -smooth_mean : smooth_mean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smooth_next_q <= '0;
    end else if (disc_filter_done_q) begin
      smooth_next_q <= smooth_next;
    end
  end

  assign quiet = smooth_magnitude < SmoothWidth'(hostif_filter_cfg.settle_thresh);

  // HANDOVER LOAD
  // The closed rate goes into the integrator and onto the loop output at once,
  // and stays there through the rest of PN_VERIFY, because acquisition drops
  // its bin in the same cycle.
  assign load = acq_filter_handover.valid & mode_filter_verify;
  assign handover_integ = IntegWidth'(acq_filter_handover.rate) <<< IntegFracBits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (load) begin
      loaded_q <= 1'b1;
    end else if (!mode_filter_verify) begin
      loaded_q <= 1'b0;
    end
  end

  assign keep = loaded_q & mode_filter_verify;

  // COMMIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_q                <= '0;
      engaged_q              <= 1'b0;
      reference_q            <= '0;
      smooth_q               <= '0;
      settle_count_q         <= '0;
      hold_count_q           <= '0;
      ladder_count_q         <= '0;
      filter_codegen_loop_q  <= '0;
      filter_codegen_aid_q   <= '0;
      filter_hostif_status_q <= '0;
    end else if (load) begin
      integ_q                <= handover_integ;
      engaged_q              <= 1'b0;
      reference_q            <= '0;
      smooth_q               <= '0;
      settle_count_q         <= '0;
      hold_count_q           <= '0;
      ladder_count_q         <= '0;
      filter_codegen_loop_q  <= acq_filter_handover.rate;
      filter_codegen_aid_q   <= '0;
      filter_hostif_status_q <= '0;
    end else if (mode_filter_off) begin
      integ_q                <= keep ? integ_q : '0;
      engaged_q              <= 1'b0;
      reference_q            <= '0;
      smooth_q               <= '0;
      settle_count_q         <= '0;
      hold_count_q           <= '0;
      ladder_count_q         <= '0;
      filter_codegen_loop_q  <= keep ? filter_codegen_loop_q : '0;
      filter_codegen_aid_q   <= '0;
      filter_hostif_status_q <= '0;
    end else if (timer_filter_commit) begin
      hold_count_q <= hold_done ? hold_count_q : hold_count_q + 1'b1;
      if (!track_q) ladder_count_q <= '0;
      else if (narrow_q && !(&ladder_count_q)) ladder_count_q <= ladder_count_q + 1'b1;
      integ_q <= integ_next_q;
      filter_codegen_loop_q <= loop_next_q;
      smooth_q <= smooth_next_q;
      settle_count_q <= quiet ? ((settle_count_q == 8'hFF) ? 8'hFF : settle_count_q + 1'b1) : '0;
      filter_hostif_status_q.discriminator <= disc_filter_value_q;
      filter_hostif_status_q.integrator <= integ_next_q[IntegWidth-1-:CodeOffsetWidth];
      if (track_q && !engaged_q) begin
        engaged_q            <= 1'b1;
        reference_q          <= doppler_mean;
        filter_codegen_aid_q <= '0;
      end else if (track_q) begin
        filter_codegen_aid_q <= aid_next;
      end else begin
        engaged_q            <= 1'b0;
        filter_codegen_aid_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_supervisor_settled_q <= 1'b0;
    end else begin
      filter_supervisor_settled_q <= ~mode_filter_off & (settle_count_q >= hostif_filter_cfg.settle_len) &
          (settle_count_q != 8'd0);
    end
  end

endmodule
