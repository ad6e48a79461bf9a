// Lock detector dumps, false-lock check and lock flags of the carrier loop.
module apd_carrier_lockdet
  import apd_pkg::*;
  import apd_carrier_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input arm_power_t loop_lockdet_power,
    input lockdet_cfg_t carrier_lockdet_cfg,
    input logic carrier_lockdet_on,  // CARRIER_SWEEP or later
    input logic carrier_lockdet_track_on,
    input logic carrier_lockdet_sweep_entry,
    input logic carrier_lockdet_flag_restart,  // same-cycle state, for the flags alone
    output logic carrier_supervisor_prelock,
    output logic carrier_supervisor_lock,
    output logic carrier_supervisor_settled,
    output logic lockdet_loop_skip,
    output logic lockdet_loop_clear,
    output logic [MetricWidth-1:0] lockdet_carrier_metric,
    output logic [7:0] lockdet_carrier_falselock_count,
    output logic lockdet_carrier_busy
);

  typedef enum logic [1:0] {
    PhaseSearch  = 2'd0,
    PhaseVerify  = 2'd1,
    PhaseMonitor = 2'd2
  } lock_phase_e;

  localparam int unsigned ProductSumWidth = DumpWidth + 8;  // fraction times P
  localparam int unsigned TestWidth = FreqSumWidth + 8;  // tangent times Y
  localparam logic [4:0] StepDecide = 5'd8;
  localparam logic [4:0] StepMetric = 5'd16;

  lock_phase_e       phase_q;
  logic              restart;
  logic              flag_restart;
  logic              evaluate_q;
  logic        [4:0] eval_step_q;
  logic              decision_pending_q;
  logic              dump_end;

  assign restart = ~carrier_lockdet_on | carrier_lockdet_sweep_entry;

  // The supervisor reads the flags in the cycle after a state change, so they
  // restart from the state itself and not from the registered mode.
  assign flag_restart = restart | carrier_lockdet_flag_restart;

  assign lockdet_carrier_busy = evaluate_q;

  // DUMP SUMS
  logic signed [   DumpWidth-1:0] coherent_sum_q;  // C
  logic        [   DumpWidth-1:0] total_sum_q;  // P
  logic signed [FreqSumWidth-1:0] turn_sum_q;  // X
  logic signed [FreqSumWidth-1:0] dot_sum_q;  // Y
  logic        [            15:0] count_q;
  logic        [            15:0] dump_len;
  logic        [            15:0] count_next;
  logic        [            15:0] skip_q;
  logic                           accumulate;
  logic                           sums_clear;

  assign dump_len = phase_q == PhaseSearch ? {4'd0, carrier_lockdet_cfg.prelock_len}
                                           : carrier_lockdet_cfg.verify_len;
  assign accumulate = loop_lockdet_power.valid && skip_q == '0 && !restart && !evaluate_q;
  assign count_next = count_q + 1'b1;
  assign dump_end = accumulate && count_next >= dump_len;
  assign sums_clear = restart | dump_end;

  function automatic logic signed [DumpWidth-1:0] add_coherent(logic signed [DumpWidth-1:0] sum,
                                                               logic signed [PowerWidth-1:0] value);
    logic signed [DumpWidth:0] wide;
    wide = (DumpWidth + 1)'(sum) + (DumpWidth + 1)'(value);
    if (wide[DumpWidth] != wide[DumpWidth-1]) begin
      return {wide[DumpWidth], {(DumpWidth - 1) {~wide[DumpWidth]}}};
    end
    return wide[DumpWidth-1:0];
  endfunction

  function automatic logic [DumpWidth-1:0] add_total(logic [DumpWidth-1:0] sum,
                                                     logic [PowerWidth-1:0] value);
    logic [DumpWidth:0] wide;
    wide = {1'b0, sum} + (DumpWidth + 1)'(value);
    return wide[DumpWidth] ? '1 : wide[DumpWidth-1:0];
  endfunction

  function automatic logic signed [FreqSumWidth-1:0] add_freq(logic signed [FreqSumWidth-1:0] sum,
                                                              logic signed [CrossWidth-1:0] value);
    logic signed [FreqSumWidth:0] wide;
    wide = (FreqSumWidth + 1)'(sum) + (FreqSumWidth + 1)'(value);
    if (wide[FreqSumWidth] != wide[FreqSumWidth-1]) begin
      return {wide[FreqSumWidth], {(FreqSumWidth - 1) {~wide[FreqSumWidth]}}};
    end
    return wide[FreqSumWidth-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coherent_sum_q <= '0;
      total_sum_q    <= '0;
      turn_sum_q     <= '0;
      dot_sum_q      <= '0;
      count_q        <= '0;
    end else if (sums_clear) begin
      coherent_sum_q <= '0;
      total_sum_q    <= '0;
      turn_sum_q     <= '0;
      dot_sum_q      <= '0;
      count_q        <= '0;
    end else if (accumulate) begin
      coherent_sum_q <= add_coherent(coherent_sum_q, loop_lockdet_power.coherent);
      total_sum_q    <= add_total(total_sum_q, loop_lockdet_power.total);
      turn_sum_q     <= add_freq(turn_sum_q, loop_lockdet_power.turn);
      dot_sum_q      <= add_freq(dot_sum_q, loop_lockdet_power.dot);
      count_q        <= count_next;
    end
  end

  // EVALUATION SEQUENCE
  lock_phase_e                       eval_phase_q;
  logic signed [      DumpWidth-1:0] eval_coherent_q;
  logic        [      DumpWidth-1:0] eval_total_q;
  logic        [     FreqSumWidth:0] eval_turn_abs_q;
  logic                              eval_dot_positive_q;
  logic        [                7:0] fraction_q;
  logic        [                7:0] tangent_q;
  logic        [ProductSumWidth-1:0] total_shift_q;
  logic        [      TestWidth-1:0] dot_shift_q;
  logic        [ProductSumWidth-1:0] threshold_q;  // f times P
  logic        [      TestWidth-1:0] turn_limit_q;  // h times Y
  logic signed [   FreqSumWidth+1:0] dot_sum_wide;
  logic signed [   FreqSumWidth+1:0] turn_sum_wide;

  assign dot_sum_wide  = (FreqSumWidth + 2)'(add_freq(dot_sum_q, loop_lockdet_power.dot));
  assign turn_sum_wide = (FreqSumWidth + 2)'(add_freq(turn_sum_q, loop_lockdet_power.turn));

  // A restart cancels the decision of a dump but not its metric, so the
  // sequence always runs on to the metric step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evaluate_q  <= 1'b0;
      eval_step_q <= '0;
    end else if (dump_end) begin
      evaluate_q  <= 1'b1;
      eval_step_q <= '0;
    end else if (evaluate_q) begin
      evaluate_q  <= eval_step_q != StepMetric;
      eval_step_q <= eval_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_pending_q <= 1'b0;
    end else if (restart) begin
      decision_pending_q <= 1'b0;
    end else if (dump_end) begin
      decision_pending_q <= 1'b1;
    end
  end

  // The last product of a dump goes straight into the evaluation registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_phase_q        <= PhaseSearch;
      eval_coherent_q     <= '0;
      eval_total_q        <= '0;
      eval_turn_abs_q     <= '0;
      eval_dot_positive_q <= 1'b0;
    end else if (dump_end) begin
      eval_phase_q <= phase_q;
      eval_coherent_q <= add_coherent(coherent_sum_q, loop_lockdet_power.coherent);
      eval_total_q <= add_total(total_sum_q, loop_lockdet_power.total);
      eval_turn_abs_q     <= turn_sum_wide < 0 ? (FreqSumWidth + 1)'(-turn_sum_wide)
                                               : (FreqSumWidth + 1)'(turn_sum_wide);
      eval_dot_positive_q <= dot_sum_wide > 0;
    end
  end

  // Fraction products by shift and add, one multiplier bit per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fraction_q    <= '0;
      tangent_q     <= '0;
      total_shift_q <= '0;
      dot_shift_q   <= '0;
      threshold_q   <= '0;
      turn_limit_q  <= '0;
    end else if (dump_end) begin
      fraction_q    <= phase_q == PhaseSearch ? carrier_lockdet_cfg.prelock_frac
                                              : carrier_lockdet_cfg.lock_frac;
      tangent_q <= carrier_lockdet_cfg.falselock_frac;
      total_shift_q <= ProductSumWidth'(add_total(total_sum_q, loop_lockdet_power.total));
      dot_shift_q <= dot_sum_wide > 0 ? TestWidth'(dot_sum_wide) : '0;
      threshold_q <= '0;
      turn_limit_q <= '0;
    end else if (evaluate_q && eval_step_q < StepDecide) begin
      fraction_q    <= fraction_q >> 1;
      tangent_q     <= tangent_q >> 1;
      total_shift_q <= total_shift_q << 1;
      dot_shift_q   <= dot_shift_q << 1;
      threshold_q   <= threshold_q + (fraction_q[0] ? total_shift_q : '0);
      turn_limit_q  <= turn_limit_q + (tangent_q[0] ? dot_shift_q : '0);
    end
  end

  logic ratio_pass;
  logic turn_pass;
  logic decide;

  assign ratio_pass = (ProductSumWidth + 1)'($signed(
      {eval_coherent_q, 8'h00}
  )) > $signed(
      {1'b0, threshold_q}
  );
  assign turn_pass = eval_dot_positive_q
                   && (TestWidth + 1)'({eval_turn_abs_q, 6'd0}) <= (TestWidth + 1)'(turn_limit_q);
  assign decide = evaluate_q && decision_pending_q && eval_step_q == StepDecide;

  // A verify dump that misses the threshold but passes half of it is taken
  // again once with the loop running on, since a true lock at 1 dB of prompt
  // loss can slip during one dump. Noise reaches half the threshold in about
  // one dump in a hundred.
  logic ratio_half_pass;

  assign ratio_half_pass = (ProductSumWidth + 2)'($signed(
      {eval_coherent_q, 9'h000}
  )) > $signed(
      {2'b00, threshold_q}
  );

  // LOCK FLAGS
  logic prelock_q;
  logic lock_q;
  logic clear_q;
  logic retried_q;
  logic reject;
  logic retry;

  assign reject = decide && eval_phase_q == PhaseVerify && ratio_pass && !turn_pass;
  assign retry = decide && eval_phase_q == PhaseVerify && !ratio_pass && ratio_half_pass && !retried_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= PhaseSearch;
      prelock_q <= 1'b0;
      lock_q    <= 1'b0;
      clear_q   <= 1'b0;
      retried_q <= 1'b0;
    end else if (flag_restart) begin
      phase_q   <= PhaseSearch;
      prelock_q <= 1'b0;
      lock_q    <= 1'b0;
      clear_q   <= 1'b0;
      retried_q <= 1'b0;
    end else begin
      clear_q <= 1'b0;
      if (decide) retried_q <= retry;
      if (decide) begin
        unique case (eval_phase_q)
          PhaseSearch: begin
            if (ratio_pass) begin
              prelock_q <= 1'b1;
              phase_q   <= PhaseVerify;
            end
          end
          PhaseVerify: begin
            if (ratio_pass && turn_pass) begin
              lock_q  <= 1'b1;
              phase_q <= PhaseMonitor;
            end else if (retry) begin
              phase_q <= PhaseVerify;
            end else begin
              prelock_q <= 1'b0;
              clear_q   <= 1'b1;
              phase_q   <= PhaseSearch;
            end
          end
          default: begin
            lock_q    <= ratio_pass;
            prelock_q <= ratio_pass;
            if (!ratio_pass && !carrier_lockdet_track_on) begin
              clear_q <= 1'b1;
              phase_q <= PhaseSearch;
            end
          end
        endcase
      end
    end
  end

  assign carrier_supervisor_prelock = prelock_q;
  assign carrier_supervisor_lock = lock_q;
  assign lockdet_loop_clear = clear_q;

  // FALSE-LOCK SKIP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= '0;
    end else if (!carrier_lockdet_on) begin
      skip_q <= '0;
    end else if (reject) begin
      skip_q <= carrier_lockdet_cfg.skip_len;
    end else if (loop_lockdet_power.valid && skip_q != '0) begin
      skip_q <= skip_q - 1'b1;
    end
  end

  assign lockdet_loop_skip = skip_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lockdet_carrier_falselock_count <= '0;
    end else if (reject && lockdet_carrier_falselock_count != '1) begin
      lockdet_carrier_falselock_count <= lockdet_carrier_falselock_count + 1'b1;
    end
  end

  // SETTLED
  logic [15:0] settle_count_q;
  logic        settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
      settled_q      <= 1'b0;
    end else if (flag_restart || !lock_q || !carrier_lockdet_track_on) begin
      settle_count_q <= '0;
      settled_q      <= 1'b0;
    end else if (loop_lockdet_power.valid) begin
      if (settle_count_q != '1) begin
        settle_count_q <= settle_count_q + 1'b1;
      end
      settled_q <= settle_count_q + 17'd1 >= {1'b0, carrier_lockdet_cfg.settle_len};
    end
  end

  assign carrier_supervisor_settled = settled_q && lock_q;  // falls with lock in one cycle

  // LOCK METRIC
  logic        [    DumpWidth:0] remainder_q;
  logic        [MetricWidth-1:0] quotient_q;
  logic                          metric_negative_q;
  logic        [  DumpWidth-1:0] remainder_less;
  logic                          remainder_fits;
  logic signed [    DumpWidth:0] eval_coherent_next;

  assign eval_coherent_next = (DumpWidth + 1)'(add_coherent(
      coherent_sum_q, loop_lockdet_power.coherent
  ));
  assign remainder_fits = remainder_q >= {1'b0, eval_total_q};
  assign remainder_less = DumpWidth'(remainder_fits ? remainder_q - {1'b0, eval_total_q} : remainder_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q       <= '0;
      quotient_q        <= '0;
      metric_negative_q <= 1'b0;
    end else if (dump_end) begin
      remainder_q       <= eval_coherent_next < 0 ? -eval_coherent_next : eval_coherent_next;
      quotient_q        <= '0;
      metric_negative_q <= eval_coherent_next < 0;
    end else if (evaluate_q && eval_step_q < StepMetric) begin
      remainder_q <= {remainder_less, 1'b0};
      quotient_q  <= {quotient_q[MetricWidth-2:0], remainder_fits};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lockdet_carrier_metric <= '0;
    end else if (evaluate_q && eval_step_q == StepMetric && eval_phase_q != PhaseSearch) begin
      if (eval_total_q == '0) begin
        lockdet_carrier_metric <= '0;
      end else if (quotient_q[MetricWidth-1]) begin
        lockdet_carrier_metric <= metric_negative_q ? 16'sh8001 : 16'sh7fff;
      end else begin
        lockdet_carrier_metric <= metric_negative_q ? -quotient_q : quotient_q;
      end
    end
  end

endmodule
