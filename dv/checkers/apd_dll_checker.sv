// Loop filter, aiding continuity and update timing checks for the code loop.
module apd_dll_checker
  import apd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input sup_ctrl_t                         ctrl,
    input dll_cfg_t                          cfg,
    input code_rate_t                        handover,
    input logic signed [   DopplerWidth-1:0] doppler,
    input logic signed [CodeOffsetWidth-1:0] loop,
    input logic signed [CodeOffsetWidth-1:0] aid,
    input logic                              settled,
    input dll_status_t                       status,
    input logic                              close,       // a half-symbol closes
    input logic                              start,       // its update starts
    input logic                              commit,      // outputs take the update
    input logic                              disc_done,
    input logic signed [               15:0] disc_value,
    input logic                              piece_dump,
    input logic                              power_busy
);

  localparam longint IntegMax = (64'sd1 <<< 47) - 1;
  localparam longint IntegMin = -(64'sd1 <<< 47);
  localparam longint OutMax = (64'sd1 <<< 35) - 1;
  localparam longint OutMin = -(64'sd1 <<< 35);

  logic   off;
  logic   off_q;
  logic   load;
  logic   loaded;
  logic   loaded_q;
  longint loaded_rate;
  longint hold_count;
  longint hold_updates;
  int     hold_shift;
  longint wide_updates;
  int     wide_shift;
  longint ladder_count;
  logic   track_at_close;
  logic   narrow_at_close;
  int     kp_at_close;
  int     ki_at_close;
  longint ratio_at_close;
  longint doppler_mean;
  longint doppler_sum;
  logic   doppler_primed;
  logic   done_seen;
  longint model_integ;
  longint model_aid;
  longint model_loop;
  longint model_reference;
  logic   model_engaged;
  longint last_proportional;
  logic   compare_next;
  longint expect_loop;
  longint expect_aid;
  longint expect_integ;
  logic   switch_update;
  longint switch_bound;
  longint total_before;

  assign off = ctrl.state < RxCodePullin;
  assign load = handover.valid && ctrl.state == RxPnVerify;

  always_comb begin
    int shift;
    shift = int'(cfg.pull_kp_shift) - int'(cfg.pull_ki_shift) + 2;
    shift = shift < 0 ? 0 : (shift > 20 ? 20 : shift);
    hold_shift = shift;
    wide_shift = shift + 1 > int'(cfg.pull_wide) ? shift + 1 - int'(cfg.pull_wide) : 0;
    wide_updates = cfg.pull_wide == 0 ? 0 : 64'sd1 <<< shift;
    hold_updates = wide_updates + (64'sd1 <<< shift);
  end

  // Gear of the wide start for an update with the given count since the off mode, 0 after it
  function automatic int wide_gear_of(input longint count);
    longint first;
    if (count >= wide_updates) return 0;
    first = 64'sd1 <<< wide_shift;
    for (int gear = int'(cfg.pull_wide); gear > 1; gear--) begin
      if (count < first) return gear;
      first = first * 2;
    end
    return 1;
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic longint magnitude(input longint value);
    return value < 0 ? -value : value;
  endfunction

  // REFERENCE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    longint d;
    longint fold;
    longint integ;
    longint proportional;
    longint new_aid;
    logic engaged;
    logic narrow;
    int gear;
    int wide_gear;
    int kp;
    int ki;
    if (!rst_n) begin
      off_q <= 1'b1;
      loaded <= 1'b0;
      loaded_q <= 1'b0;
      loaded_rate <= 0;
      hold_count <= 0;
      ladder_count <= 0;
      track_at_close <= 1'b0;
      narrow_at_close <= 1'b0;
      kp_at_close <= 0;
      ki_at_close <= 0;
      ratio_at_close <= 0;
      doppler_mean <= 0;
      doppler_sum <= 0;
      doppler_primed <= 1'b0;
      done_seen <= 1'b0;
      model_integ <= 0;
      model_aid <= 0;
      model_loop <= 0;
      model_reference <= 0;
      model_engaged <= 1'b0;
      last_proportional <= 0;
      compare_next <= 1'b0;
      switch_update <= 1'b0;
    end else begin
      off_q <= off;
      loaded_q <= off && (load || (loaded && ctrl.state == RxPnVerify));
      compare_next <= 1'b0;
      if (load) begin
        loaded <= 1'b1;
        loaded_rate <= longint'(handover.rate);
      end else if (ctrl.state != RxPnVerify) begin
        loaded <= 1'b0;
      end
      if (off) begin
        if (load) begin
          model_integ <= longint'(handover.rate) <<< 12;
          model_loop  <= longint'(handover.rate);
        end else if (!(loaded && ctrl.state == RxPnVerify)) begin
          model_integ <= 0;
          model_loop  <= 0;
        end
        model_aid <= 0;
        hold_count <= 0;
        ladder_count <= 0;
        model_engaged <= 1'b0;
        doppler_sum <= 0;
        doppler_primed <= 1'b0;
        last_proportional <= 0;
        done_seen <= 1'b0;
      end else begin
        if (start) begin
          // Gains and ratio at the close
          narrow = ctrl.state >= RxCarrierTrack && hold_count >= hold_updates;
          kp = int'(cfg.pull_kp_shift);
          ki = int'(cfg.pull_ki_shift);
          wide_gear = wide_gear_of(hold_count);
          if (wide_gear > 0) begin
            kp = kp + wide_gear;
            ki = ki + 2 * wide_gear - 1 > 34 ? 34 : ki + 2 * wide_gear - 1;
          end else if (narrow) begin
            gear = 0;
            while ((((ladder_count >>> hold_shift) + 2) >>> (gear + 1)) != 0) gear++;
            kp = kp > int'(cfg.track_kp_shift) + gear ? kp - gear : int'(cfg.track_kp_shift);
            ki = ki > int'(cfg.track_ki_shift) + 2 * gear ? ki - 2 * gear : int'(cfg.track_ki_shift);
          end
          track_at_close <= ctrl.state >= RxCarrierTrack;
          narrow_at_close <= narrow;
          kp_at_close <= kp;
          ki_at_close <= ki;
          ratio_at_close <= longint'(cfg.aid_ratio);
          doppler_primed <= 1'b1;
          if (doppler_primed) begin
            doppler_sum  <= doppler_sum + longint'(doppler) - (doppler_sum >>> 8);
            doppler_mean <= (doppler_sum + longint'(doppler) - (doppler_sum >>> 8)) >>> 8;
          end else begin
            doppler_sum  <= longint'(doppler) <<< 8;
            doppler_mean <= longint'(doppler);
          end
          done_seen <= 1'b0;
        end
        if (disc_done) done_seen <= 1'b1;
        if (commit) begin
          d = longint'(disc_value);
          if (hold_count < hold_updates) hold_count <= hold_count + 1;
          if (!track_at_close) ladder_count <= 0;
          else if (narrow_at_close && ladder_count < (64'sd1 <<< 24) - 1)
            ladder_count <= ladder_count + 1;
          fold = (model_engaged && !track_at_close) ? (model_aid <<< 12) : 0;
          integ = clamp(model_integ + fold + (d <<< ki_at_close), IntegMin, IntegMax);
          proportional = d <<< kp_at_close;
          engaged = model_engaged;
          if (track_at_close && !engaged) begin
            new_aid = 0;
            model_reference <= doppler_mean;
            model_engaged   <= 1'b1;
          end else if (track_at_close) begin
            new_aid =
                clamp((ratio_at_close * (doppler_mean - model_reference)) >>> 8, OutMin, OutMax);
          end else begin
            new_aid = 0;
            model_engaged <= 1'b0;
          end
          expect_integ <= integ;
          expect_loop <= clamp((integ + proportional) >>> 12, OutMin, OutMax);
          expect_aid <= new_aid;
          model_integ <= integ;
          model_aid <= new_aid;
          model_loop <= clamp((integ + proportional) >>> 12, OutMin, OutMax);
          total_before <= model_loop + model_aid;
          switch_update <= (track_at_close != engaged);
          switch_bound <= (magnitude(
              proportional
          ) + magnitude(
              last_proportional
          ) + magnitude(
              d <<< ki_at_close
          )) / 4096 + 2;
          last_proportional <= proportional;
          compare_next <= 1'b1;
        end
      end
    end
  end

  // OUTPUT CHECKS
  always_ff @(posedge clk) begin
    if (rst_n && compare_next && !off) begin
      assert (longint'(loop) == expect_loop && longint'(aid) == expect_aid)
      else
        $error("dll: loop %0d aid %0d, expected %0d and %0d", loop, aid, expect_loop, expect_aid);
      assert (longint'($signed(status.integrator)) == (expect_integ >>> 12))
      else $error("dll: integrator %0d, expected %0d", status.integrator, expect_integ >>> 12);
    end
    if (rst_n && off_q && !loaded_q) begin
      assert (loop == '0 && aid == '0 && !settled)
      else $error("dll: outputs not zero below CODE_PULLIN");
    end
    if (rst_n && loaded_q) begin
      assert (longint'(loop) == loaded_rate && aid == '0 && !settled)
      else $error("dll: loop %0d aid %0d after the handover, expected the rate %0d", loop, aid, loaded_rate);
    end
    if (rst_n && handover.valid) begin
      assert (ctrl.state == RxPnVerify)
      else $error("dll: handover outside PN_VERIFY");
    end
    if (rst_n && !off) begin
      assert (!(close && !start))
      else $error("dll: half-symbol closed while the previous update was running");
      if (commit) begin
        assert (done_seen || disc_done)
        else $error("dll: discriminator not done at the commit");
      end
      assert (!(piece_dump && power_busy))
      else $error("dll: piece dumped while the power stage was busy");
    end
  end

  // CODE RATE AT THE AIDING SWITCHES
  // At engagement and at the fold after a carrier loss, loop + aid may move
  // only by the loop filter terms of that update.
  longint rate_step;
  logic   switch_check;

  assign rate_step = magnitude(longint'(loop) + longint'(aid) - total_before);
  assign switch_check = rst_n && compare_next && switch_update && !off;

  code_rate_continuous_at_switch :
  assert property (@(posedge clk) disable iff (!rst_n) switch_check |-> rate_step <= switch_bound)
  else
    $error(
        "dll: code rate stepped by %0d at an aiding switch (bound %0d)", rate_step, switch_bound
    );

  aid_zero_at_switch :
  assert property (@(posedge clk) disable iff (!rst_n) switch_check |-> aid == '0)
  else $error("dll: aiding not zero at engagement or fold");

endmodule

bind apd_dll apd_dll_checker u_dll_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctrl      (supervisor_dll_ctrl),
    .cfg       (hostif_dll_cfg),
    .handover  (acq_dll_handover),
    .doppler   (carrier_dll_doppler),
    .loop      (dll_codegen_loop),
    .aid       (dll_codegen_aid),
    .settled   (dll_supervisor_settled),
    .status    (dll_hostif_status),
    .close     (close),
    .start     (start),
    .commit    (commit),
    .disc_done (u_disc.disc_filter_done_q),
    .disc_value(u_disc.disc_filter_value_q),
    .piece_dump(u_corr.dump),
    .power_busy(u_corr.seq_q != '0)
);
