// Chip accounting, slew and timing checks for the code generator.
module apd_codegen_checker
  import apd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input bb_t                                bb,
    input codegen_cfg_t                       cfg,
    input sup_ctrl_t                          ctrl,
    input reacq_t                             reacq,
    input logic signed  [CodeOffsetWidth-1:0] bin,
    input logic signed  [CodeOffsetWidth-1:0] loop,
    input logic signed  [CodeOffsetWidth-1:0] aid,
    input logic signed  [CodeOffsetWidth-1:0] coast_rate,
    input slew_t                              slew,
    input logic                               busy,
    input replica_t                           replica,
    input logic                               design_pending,  // carry waiting for the next sample
    input logic                               design_step,     // half-chip register steps
    input logic                               design_absorb,
    input logic                               design_advance,
    input logic         [  HalfChipWidth-1:0] design_phase,
    input logic         [  LfsrStagesMax-1:0] design_lfsr1,
    input logic         [  LfsrStagesMax-1:0] design_lfsr2,
    input logic         [                3:0] design_taps
);

  localparam int unsigned MaxPeriod = 1 << CodePeriodWidth;
  localparam int unsigned AdvanceReadyCycle = 10;  // edge distances formed after reset

  // MODEL STATE
  bit                                  code_table                                  [MaxPeriod];
  logic            [LfsrStagesMax-1:0] state1_table                                [MaxPeriod];
  logic            [LfsrStagesMax-1:0] state2_table                                [MaxPeriod];
  int unsigned                         since_reset;
  logic                                advance_ready;
  logic                                table_ready;
  logic                                counted;
  logic                                coast;
  logic                                mean_clear;
  longint signed                       mean;  // applied rate, 2^-20 units of the offset
  longint signed                       mean_count;
  longint signed                       mean_sample;
  int                                  mean_wait;  // edges until the pending sample enters
  longint signed                       coast_expected;
  longint unsigned                     period_taken;  // periods below 3 count as 3
  logic                                counted_q;
  logic                                lfsrs_match_q;
  logic                                taps_match_q;
  logic                                idle;
  logic                                apply;
  longint unsigned                     model_acc;
  logic                                model_pending;
  logic                                model_active;
  logic                                model_advance;
  int unsigned                         model_left;
  int unsigned                         design_taken;
  int unsigned                         requested;
  logic                                idle_q;
  longint unsigned                     model_phase;
  longint unsigned                     model_phase_q1;
  logic                                model_stepped_q1;
  logic                                model_slewing_q1;
  logic                                valid_q1;
  logic                                prompt_zero_q;
  longint unsigned                     period_half;
  logic                                model_step;
  logic                                model_absorb;
  logic                                model_advance_step;

  assign idle = ctrl.state == RxIdle;
  assign apply = bb.valid & ~idle;
  assign period_taken = (cfg.period < 3) ? 64'd3 : longint'(cfg.period);
  assign period_half = 2 * period_taken;
  assign advance_ready = since_reset >= AdvanceReadyCycle;
  assign coast = ctrl.fast_reacq & reacq.coast;
  assign mean_clear = idle | (ctrl.state == RxPnSearch);

  function automatic bit lfsr_bit(input logic [LfsrStagesMax-1:0] state, input int stages);
    return state[stages-1];
  endfunction

  // Build the code of one period with plain integer arithmetic.
  task automatic build_table();
    logic [LfsrStagesMax-1:0] state1;
    logic [LfsrStagesMax-1:0] state2;
    int stages1;
    int stages2;
    bit feedback;
    stages1 = (cfg.lfsr1_len > 19) ? 20 : int'(cfg.lfsr1_len) + 1;
    stages2 = (cfg.lfsr2_len > 19) ? 20 : int'(cfg.lfsr2_len) + 1;
    state1  = cfg.lfsr1_init & LfsrStagesMax'((1 << stages1) - 1);
    state2  = cfg.lfsr2_init & LfsrStagesMax'((1 << stages2) - 1);
    for (int j = 0; j < int'(period_taken); j++) begin
      state1_table[j] = state1;
      state2_table[j] = state2;
      code_table[j] = lfsr_bit(state1, stages1) ^ (cfg.gold & lfsr_bit(state2, stages2));
      feedback = 1'b0;
      for (int k = 1; k <= stages1; k++) if (cfg.lfsr1_taps[k-1]) feedback ^= state1[k-1];
      state1   = LfsrStagesMax'({state1, feedback}) & LfsrStagesMax'((1 << stages1) - 1);
      feedback = 1'b0;
      for (int k = 1; k <= stages2; k++) if (cfg.lfsr2_taps[k-1]) feedback ^= state2[k-1];
      state2 = LfsrStagesMax'({state2, feedback}) & LfsrStagesMax'((1 << stages2) - 1);
    end
  endtask

  function automatic bit chip_at(input longint unsigned half_chip);
    return code_table[int'((half_chip%period_half)/2)];
  endfunction

  // NCO AND SLEW MODEL
  always_comb begin
    model_absorb       = apply & model_active & ~model_advance & model_pending;
    model_advance_step = ~apply & model_active & model_advance & advance_ready;
    model_step         = ~idle & ((apply & model_pending & ~model_absorb) | model_advance_step);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    longint signed total;
    longint signed offset_now;
    if (!rst_n) begin
      model_acc <= 0;
      model_pending <= 1'b0;
      model_active <= 1'b0;
      model_advance <= 1'b0;
      model_left <= 0;
      design_taken <= 0;
      requested <= 0;
      idle_q <= 1'b1;
      model_phase <= 2;
      model_phase_q1 <= 2;
      model_stepped_q1 <= 1'b0;
      model_slewing_q1 <= 1'b0;
      valid_q1 <= 1'b0;
      prompt_zero_q <= 1'b0;
      since_reset <= 0;
      table_ready <= 1'b0;
    end else begin
      if (!advance_ready) since_reset <= since_reset + 1;
      valid_q1 <= bb.valid;
      idle_q   <= idle;
      if (replica.valid) prompt_zero_q <= replica.phase[HalfChipWidth-1:1] == '0;
      else if (idle) prompt_zero_q <= 1'b0;
      if (bb.valid) begin
        model_stepped_q1 <= apply & model_pending & ~model_absorb;
        model_slewing_q1 <= model_active & ~idle;
      end
      if (valid_q1) model_phase_q1 <= model_phase;
      if (idle) begin
        model_acc <= 0;
        model_pending <= 1'b0;
        model_active <= 1'b0;
        model_phase <= 2;
      end else begin
        if (idle_q) begin
          build_table();
          table_ready <= 1'b1;
        end
        if (apply) begin
          offset_now = coast ? coast_expected : longint'(bin) + longint'(loop) + longint'(aid);
          total = longint'(cfg.chip_rate) + offset_now;
          if (total < 0) total = 0;
          if (total > 64'h0000_FFFF_FFFF_FFFF) total = 64'h0000_FFFF_FFFF_FFFF;
          model_pending <= ((model_acc + longint'(total)) >> CodeNcoWidth) != 0;
          model_acc <= (model_acc + longint'(total)) & 64'h0000_FFFF_FFFF_FFFF;
        end
        if (model_step) model_phase <= (model_phase + 1) % period_half;
        if (slew.valid && !model_active) begin
          model_active <= slew.count != 0;
          model_advance <= slew.advance;
          model_left <= int'(slew.count);
        end else if (model_absorb || model_advance_step) begin
          model_left <= model_left - 1;
          if (model_left == 1) model_active <= 1'b0;
        end
        if (slew.valid && !busy) begin
          requested <= int'(slew.count);
          design_taken <= 0;
        end else if (design_absorb || design_advance) begin
          design_taken <= design_taken + 1;
        end
      end
    end
  end

  // COAST RATE
  // Samples taken with every lock held and no coast enter a running mean whose
  // weight is 2^-k after 2^k samples, down to 2^-20. A sample enters nine edges
  // after it is taken, and the rate shows the mean one edge later.
  always_ff @(posedge clk or negedge rst_n) begin
    longint signed difference;
    longint signed count;
    longint signed offset_taken;
    int shift;
    if (!rst_n) begin
      mean <= 0;
      mean_count <= 0;
      mean_sample <= 0;
      mean_wait <= 0;
      coast_expected <= 0;
    end else begin
      coast_expected <= mean >>> 20;
      if (mean_clear) begin
        mean <= 0;
        mean_count <= 0;
        mean_wait <= 0;
      end else begin
        if (mean_wait == 1) begin
          count = mean_count + 1 > (64'sd1 <<< 21) - 1 ? (64'sd1 <<< 21) - 1 : mean_count + 1;
          shift = 0;
          while (shift < 20 && (count >>> (shift + 1)) != 0) shift++;
          difference = (mean_sample <<< 20) - mean;
          mean <= mean + (difference >>> shift);
          mean_count <= count;
        end
        if (mean_wait > 0) mean_wait <= mean_wait - 1;
        if (apply && ctrl.locks_held && !coast) begin
          offset_taken = longint'(bin) + longint'(loop) + longint'(aid);
          mean_sample <= clamp_offset(offset_taken);
          mean_wait <= 9;
        end
      end
    end
  end

  function automatic longint signed clamp_offset(input longint signed value);
    longint signed high;
    high = (64'sd1 <<< (CodeOffsetWidth - 1)) - 1;
    return value > high ? high : (value < -high - 1 ? -high - 1 : value);
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (longint'(coast_rate) == coast_expected)
      else $error("codegen: coast rate %0d, expected %0d", coast_rate, coast_expected);
    end
  end

  // CHIP ACCOUNTING
  always_ff @(posedge clk) begin
    if (rst_n && !idle) begin
      if (apply) begin
        assert (design_pending == model_pending)
        else $error("codegen: NCO carry %0b, model %0b", design_pending, model_pending);
      end
      assert (design_step == model_step)
      else $error("codegen: register step %0b, model %0b", design_step, model_step);
      assert (design_absorb == model_absorb && design_advance == model_advance_step)
      else $error("codegen: slew step mismatch");
      assert (busy == model_active)
      else $error("codegen: busy %0b, model %0b", busy, model_active);
      assert (busy || apply || !design_step)
      else $error("codegen: step between samples outside a slew");
      if (!busy && $past(busy) === 1'b1 && !idle_q) begin
        assert (design_taken == requested)
        else $error("codegen: slew of %0d ended after %0d steps", requested, design_taken);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && replica.valid && !idle && $past(idle, 2) === 1'b0 && $past(idle, 3) === 1'b0) begin
      assert (longint'(replica.phase) == model_phase_q1)
      else $error("codegen: phase %0d, counted %0d", replica.phase, model_phase_q1);
      assert (replica.prompt == chip_at(
          model_phase_q1
      ) && replica.early == chip_at(
          model_phase_q1 + 1
      ) && replica.late == chip_at(
          model_phase_q1 + period_half - 1
      ))
      else
        $error(
            "codegen: chips E/P/L %0b%0b%0b differ from the code at half-chip %0d",
            replica.early,
            replica.prompt,
            replica.late,
            model_phase_q1
        );
      assert (replica.step == model_stepped_q1 && replica.slewing == model_slewing_q1)
      else $error("codegen: step or slewing flag differs from the model");
      assert (replica.epoch == (replica.phase[HalfChipWidth-1:1] == '0 && !prompt_zero_q))
      else $error("codegen: epoch flag at phase %0d", replica.phase);
    end
  end

  // REGISTER AGAINST THE COUNTED POSITION
  // The half-chip register, its taps and both LFSRs are compared in every
  // cycle, so a step that the replica flags do not show is still counted. The
  // tables are read only in procedural code, because Verilator copies an
  // array on every clock once a concurrent assertion samples it.
  function automatic bit lfsrs_hold(input logic [HalfChipWidth-1:0] phase,
                                    input logic [LfsrStagesMax-1:0] state1,
                                    input logic [LfsrStagesMax-1:0] state2);
    longint unsigned chip;
    chip = ((longint'(phase) + 2) / 2) % period_taken;
    return state1 == state1_table[int'(chip)] && state2 == state2_table[int'(chip)];
  endfunction

  function automatic bit taps_hold(input longint unsigned phase, input logic [3:0] taps);
    return taps == {chip_at(phase + 1), chip_at(phase), chip_at(phase + period_half - 1),
                    chip_at(phase + period_half - 2)};
  endfunction

  assign counted = !idle && !idle_q && table_ready;

  // Table matches are registered, so the properties below sample plain flags
  // of the previous cycle and never the tables themselves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_q     <= 1'b0;
      lfsrs_match_q <= 1'b0;
      taps_match_q  <= 1'b0;
    end else begin
      counted_q     <= counted;
      lfsrs_match_q <= lfsrs_hold(design_phase, design_lfsr1, design_lfsr2);
      taps_match_q  <= taps_hold(model_phase, design_taps);
    end
  end

  property register_counts_steps;
    @(posedge clk) disable iff (!rst_n) counted |-> longint'(design_phase) == model_phase;
  endproperty

  property lfsrs_follow_register;
    @(posedge clk) disable iff (!rst_n) counted_q |-> lfsrs_match_q;
  endproperty

  property taps_follow_register;
    @(posedge clk) disable iff (!rst_n) counted_q |-> taps_match_q;
  endproperty

  assert property (register_counts_steps)
  else $error("codegen: half-chip register %0d, counted %0d", design_phase, model_phase);
  assert property (lfsrs_follow_register)
  else $error("codegen: LFSR states differ from the code in the previous cycle");
  assert property (taps_follow_register)
  else $error("codegen: register taps differ from the code in the previous cycle");

  // VALID TIMING AND HANDSHAKE
  property replica_follows_sample;
    @(posedge clk) disable iff (!rst_n) bb.valid |-> ##2 replica.valid;
  endproperty

  property replica_has_sample;
    @(posedge clk) disable iff (!rst_n) replica.valid |-> $past(
        bb.valid, 2
    );
  endproperty

  property replica_carries_sample;
    @(posedge clk) disable iff (!rst_n) replica.valid |-> replica.sample == $past(
        bb.sample, 2
    );
  endproperty

  property busy_after_accept;
    @(posedge clk) disable iff (!rst_n) $rose(
        busy
    ) |-> $past(
        slew.valid && !busy && slew.count != '0 && ctrl.state != RxIdle
    );
  endproperty

  property idle_not_busy;
    @(posedge clk) disable iff (!rst_n) $past(
        ctrl.state == RxIdle
    ) |-> !busy;
  endproperty

  assert property (replica_follows_sample)
  else $error("codegen: replica not 2 cycles after sample");
  assert property (replica_has_sample)
  else $error("codegen: replica without a sample");
  assert property (replica_carries_sample)
  else $error("codegen: replica sample changed");
  assert property (busy_after_accept)
  else $error("codegen: busy without an accepted request");
  assert property (idle_not_busy)
  else $error("codegen: busy in IDLE");

  // COVER
  c_delay_slew :
  cover property (@(posedge clk) disable iff (!rst_n)
    slew.valid && !busy && !slew.advance && (slew.count != '0));

  c_advance_slew :
  cover property (@(posedge clk) disable iff (!rst_n)
    slew.valid && !busy && slew.advance && (slew.count != '0));

  c_coast :
  cover property (@(posedge clk) disable iff (!rst_n) reacq.coast);

  c_coast_mean :
  cover property (@(posedge clk) disable iff (!rst_n) coast && coast_expected != 0);

  c_aiding :
  cover property (@(posedge clk) disable iff (!rst_n) aid != '0);

  c_loop_and_bin :
  cover property (@(posedge clk) disable iff (!rst_n) (loop != '0) && (bin != '0));

endmodule

bind apd_codegen apd_codegen_checker u_codegen_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .bb            (frontend_codegen_bb),
    .cfg           (hostif_codegen_cfg),
    .ctrl          (supervisor_codegen_ctrl),
    .reacq         (supervisor_codegen_reacq),
    .bin           (acq_codegen_bin),
    .loop          (dll_codegen_loop),
    .aid           (dll_codegen_aid),
    .coast_rate    (codegen_chain_coast_rate),
    .slew          (acq_codegen_slew),
    .busy          (codegen_acq_slew_busy),
    .replica       (codegen_chain_replica),
    .design_pending(u_chips.nco_chips_step_q),
    .design_step   (u_chips.register_step),
    .design_absorb (u_chips.absorb),
    .design_advance(u_chips.advance_step),
    .design_phase  (u_chips.chips_output_phase_q),
    .design_lfsr1  (u_chips.lfsr1_q),
    .design_lfsr2  (u_chips.lfsr2_q),
    .design_taps   (u_chips.taps_q)
);
