// Half-symbol update of arm AGC, Costas loop filter, sweep and Doppler word.
module apd_carrier_loop
  import apd_pkg::*;
  import apd_carrier_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  arm_dump_t                       despread_loop_dump,
    input  loop_cfg_t                       carrier_loop_cfg,
    input  logic                            carrier_loop_on,            // CARRIER_SWEEP or later
    input  logic                            carrier_loop_sweep_state,
    input  logic                            carrier_loop_verify_on,
    input  logic                            carrier_loop_track_on,
    input  logic                            carrier_loop_sweep_entry,
    input  logic                            carrier_loop_fast,          // fast reacquisition pass
    input  logic signed [ DopplerWidth-1:0] carrier_loop_stored,
    input  logic                            lockdet_loop_prelock,
    input  logic                            lockdet_loop_lock,
    input  logic                            lockdet_loop_settled,
    input  logic                            lockdet_loop_skip,
    input  logic                            lockdet_loop_clear,         // verification failed
    output logic signed [ DopplerWidth-1:0] carrier_chain_doppler,
    output arm_power_t                      loop_lockdet_power,
    output logic        [GainHighWidth-1:0] loop_carrier_gain,
    output logic                            loop_carrier_busy,
    output logic                            loop_carrier_doppler_load,
    output logic                            loop_carrier_sweep_step
);

  // SEQUENCER STEPS
  localparam logic [4:0] StepShift = 5'd0;
  localparam logic [4:0] StepNormFirst = 5'd1;
  localparam logic [4:0] StepNormLast = 5'd6;
  localparam logic [4:0] StepArms = 5'd7;
  localparam logic [4:0] StepError = 5'd8;
  localparam logic [4:0] StepSquareI = 5'd9;
  localparam logic [4:0] StepSquareQ = 5'd10;
  localparam logic [4:0] StepDotI = 5'd11;
  localparam logic [4:0] StepDotQ = 5'd12;
  localparam logic [4:0] StepTurnA = 5'd13;
  localparam logic [4:0] StepTurnB = 5'd14;
  localparam logic [4:0] StepGain = 5'd15;
  localparam logic [4:0] StepTerm1 = 5'd16;
  localparam logic [4:0] StepTerm2 = 5'd17;
  localparam logic [4:0] StepTerm3 = 5'd18;
  localparam logic [4:0] StepRate = 5'd21;
  localparam logic [4:0] StepSum = 5'd22;
  localparam logic [4:0] StepFrequency = 5'd23;
  localparam logic [4:0] StepOutput = 5'd24;
  localparam logic [4:0] StepDoppler = 5'd25;
  localparam int unsigned MulLatency = 2;
  localparam int unsigned AverageCountWidth = AverageShiftMax + 1;

  logic       busy_q;
  logic [4:0] step_q;
  logic       start;
  logic [4:0] back_step;  // step whose product is in mul_q

  assign start = despread_loop_dump.valid & ~busy_q;
  assign back_step = step_q - 5'(MulLatency);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start) begin
      busy_q <= 1'b1;
      step_q <= StepShift;
    end else if (busy_q) begin
      busy_q <= step_q != StepDoppler;
      step_q <= step_q + 1'b1;
    end
  end

  assign loop_carrier_busy = busy_q;

  // MODE AT THE START OF AN UPDATE
  logic loop_on_q;
  logic third_order_q;
  logic coherent_q;
  logic agc_slow_q;
  logic open_q;  // loop terms forced to zero
  logic reset_integrators_q;
  logic fold_q;
  logic load_q;
  logic average_on_q;  // CARRIER_VERIFY
  logic track_entry_q;
  logic average_ready_q;
  logic [AverageCountWidth-1:0] average_count_q;  // updates in CARRIER_VERIFY
  logic clear_pending_q;
  logic fold_pending_q;
  logic load_pending_q;

  // The pull-in loop keeps the noncoherent AGC through CARRIER_VERIFY, because
  // a coherent AGC raises the gain on every slip and runs away at 48.3 dB-Hz.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_on_q           <= 1'b0;
      third_order_q       <= 1'b0;
      coherent_q          <= 1'b0;
      agc_slow_q          <= 1'b0;
      open_q              <= 1'b1;
      reset_integrators_q <= 1'b0;
      fold_q              <= 1'b0;
      load_q              <= 1'b0;
      average_on_q        <= 1'b0;
      track_entry_q       <= 1'b0;
      average_ready_q     <= 1'b0;
    end else if (start) begin
      loop_on_q           <= carrier_loop_on;
      third_order_q       <= carrier_loop_track_on;
      coherent_q          <= carrier_loop_track_on;
      agc_slow_q          <= lockdet_loop_settled;
      open_q              <= ~carrier_loop_on | lockdet_loop_skip;
      reset_integrators_q <= clear_pending_q | fold_pending_q;
      fold_q              <= fold_pending_q & ~clear_pending_q & ~load_pending_q;
      load_q              <= load_pending_q;
      average_on_q        <= carrier_loop_verify_on & ~carrier_loop_track_on;
      track_entry_q       <= carrier_loop_track_on & ~third_order_q;
      average_ready_q     <= average_count_q != '0;
    end
  end

  // A request that arrives while an update runs waits for the next one. A
  // failed verification leaves the loop out of the fold, so that the sweep
  // resumes where it stopped and not where the pull-in loop wandered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_pending_q <= 1'b0;
      fold_pending_q  <= 1'b0;
      load_pending_q  <= 1'b0;
    end else if (!carrier_loop_on) begin
      clear_pending_q <= 1'b0;
      fold_pending_q  <= 1'b0;
      load_pending_q  <= 1'b0;
    end else if (start || lockdet_loop_clear || carrier_loop_sweep_entry) begin
      clear_pending_q <= lockdet_loop_clear | (clear_pending_q & ~start);
      fold_pending_q  <= carrier_loop_sweep_entry | (fold_pending_q & ~start);
      load_pending_q  <= carrier_loop_sweep_entry ? carrier_loop_fast : load_pending_q & ~start;
    end
  end

  // ARM SHIFT
  function automatic logic signed [NormWidth-1:0] shift_part(logic signed [ArmWidth-1:0] part,
                                                             logic [4:0] shift);
    logic signed [ArmWidth:0] rounded;
    rounded = {part[ArmWidth-1], part};
    if (shift != '0) begin
      rounded = rounded + ((ArmWidth + 1)'(1) <<< (shift - 1'b1));
    end
    rounded = rounded >>> shift;
    if (rounded > 33'sd32767) begin
      return 16'sh7fff;
    end
    if (rounded < -33'sd32768) begin
      return 16'sh8000;
    end
    return rounded[NormWidth-1:0];
  endfunction

  logic signed [NormWidth-1:0] x_q[4];  // I1, Q1, I2, Q2

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q <= '{default: '0};
    end else if (busy_q && step_q == StepShift) begin
      x_q[0] <= shift_part(despread_loop_dump.parts.i1, carrier_loop_cfg.arm_shift);
      x_q[1] <= shift_part(despread_loop_dump.parts.q1, carrier_loop_cfg.arm_shift);
      x_q[2] <= shift_part(despread_loop_dump.parts.i2, carrier_loop_cfg.arm_shift);
      x_q[3] <= shift_part(despread_loop_dump.parts.q2, carrier_loop_cfg.arm_shift);
    end
  end

  // SHARED MULTIPLIER
  logic        [    GainWidth-1:0] gain_q;
  logic signed [ OperandWidth-1:0] gain_operand;
  logic signed [    NormWidth-1:0] norm_q       [4];
  logic signed [    NormWidth-1:0] arm_i_q;
  logic signed [    NormWidth-1:0] arm_q_q;
  logic signed [   ErrorWidth-1:0] error_q;
  logic signed [AgcErrorWidth-1:0] agc_error_q;
  logic signed [ OperandWidth-1:0] operand_a;
  logic signed [ OperandWidth-1:0] operand_b;
  logic signed [ OperandWidth-1:0] operand_a_q;
  logic signed [ OperandWidth-1:0] operand_b_q;
  logic signed [     MulWidth-1:0] mul_q;
  logic        [             15:0] term_gain;

  assign gain_operand = OperandWidth'(gain_q[GainWidth-1:GainWidth-GainHighWidth]);
  assign loop_carrier_gain = gain_q[GainWidth-1:GainWidth-GainHighWidth];

  always_comb begin
    unique case (step_q)
      StepTerm1: term_gain = third_order_q ? carrier_loop_cfg.track_k1 : carrier_loop_cfg.pull_k1;
      StepTerm2: term_gain = third_order_q ? carrier_loop_cfg.track_k2 : carrier_loop_cfg.pull_k2;
      default:   term_gain = carrier_loop_cfg.track_k3;
    endcase
  end

  always_comb begin
    operand_a = '0;
    operand_b = '0;
    unique case (step_q)
      5'd1, 5'd2, 5'd3, 5'd4: begin
        operand_a = OperandWidth'(x_q[step_q[1:0]-2'd1]);
        operand_b = gain_operand;
      end
      StepError: begin
        operand_a = OperandWidth'(arm_i_q);
        operand_b = OperandWidth'(arm_q_q);
      end
      StepSquareI: begin
        operand_a = OperandWidth'(arm_i_q);
        operand_b = OperandWidth'(arm_i_q);
      end
      StepSquareQ: begin
        operand_a = OperandWidth'(arm_q_q);
        operand_b = OperandWidth'(arm_q_q);
      end
      StepDotI: begin
        operand_a = OperandWidth'(norm_q[0]);
        operand_b = OperandWidth'(norm_q[2]);
      end
      StepDotQ: begin
        operand_a = OperandWidth'(norm_q[1]);
        operand_b = OperandWidth'(norm_q[3]);
      end
      StepTurnA: begin
        operand_a = OperandWidth'(norm_q[0]);
        operand_b = OperandWidth'(norm_q[3]);
      end
      StepTurnB: begin
        operand_a = OperandWidth'(norm_q[1]);
        operand_b = OperandWidth'(norm_q[2]);
      end
      StepGain: begin
        operand_a = gain_operand;
        operand_b = OperandWidth'(agc_error_q);
      end
      StepTerm1, StepTerm2, StepTerm3: begin
        operand_a = {2'b00, term_gain};
        operand_b = OperandWidth'(error_q);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_a_q <= '0;
      operand_b_q <= '0;
      mul_q       <= '0;
    end else if (busy_q) begin
      operand_a_q <= operand_a;
      operand_b_q <= operand_b;
      mul_q       <= operand_a_q * operand_b_q;
    end
  end

  // NORMALIZED ARMS AND ERROR
  function automatic logic signed [NormWidth-1:0] round_shift(logic signed [MulWidth-1:0] product,
                                                              int unsigned shift);
    logic signed [MulWidth-1:0] shifted;
    shifted = (product + (MulWidth'(1) <<< (shift - 1))) >>> shift;
    if (shifted > 36'sd32767) begin
      return 16'sh7fff;
    end
    if (shifted < -36'sd32768) begin
      return 16'sh8000;
    end
    return shifted[NormWidth-1:0];
  endfunction

  function automatic logic signed [NormWidth-1:0] add_norm(logic signed [NormWidth-1:0] a,
                                                           logic signed [NormWidth-1:0] b);
    logic signed [NormWidth:0] sum;
    sum = {a[NormWidth-1], a} + {b[NormWidth-1], b};
    if (sum[NormWidth] != sum[NormWidth-1]) begin
      return {sum[NormWidth], {(NormWidth - 1) {~sum[NormWidth]}}};
    end
    return sum[NormWidth-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_q <= '{default: '0};
    end else if (busy_q && step_q >= StepNormFirst + 5'(MulLatency) && step_q <= StepNormLast) begin
      norm_q[back_step[1:0]-2'd1] <= round_shift(mul_q, 12);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_i_q <= '0;
      arm_q_q <= '0;
    end else if (busy_q && step_q == StepArms) begin
      arm_i_q <= add_norm(norm_q[0], norm_q[2]);
      arm_q_q <= add_norm(norm_q[1], norm_q[3]);
    end
  end

  // The error is bounded, so that an arm gain far above its level cannot kick
  // the Doppler word by more than the proportional gain times the bound. The
  // bound clips only noise tails, because a locked signal gives at most a
  // quarter of it.
  localparam logic signed [ErrorWidth-1:0] ErrorHigh = ErrorWidth'(ErrorBound);
  localparam logic signed [ErrorWidth-1:0] ErrorLow = -ErrorWidth'(ErrorBound);

  logic signed [ErrorWidth-1:0] error_full;

  assign error_full = round_shift(mul_q, 14);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (busy_q && back_step == StepError) begin
      if (error_full > ErrorHigh) error_q <= ErrorHigh;
      else if (error_full < ErrorLow) error_q <= ErrorLow;
      else error_q <= error_full;
    end
  end

  // ARM POWERS AND SPLIT-ARM PRODUCTS
  logic        [PowerWidth-1:0] square_i_q;
  logic        [PowerWidth-1:0] square_q_q;
  logic signed [PowerWidth-1:0] coherent_power_q;
  logic        [PowerWidth-1:0] total_power_q;
  logic signed [CrossWidth-1:0] dot_q;
  logic signed [CrossWidth-1:0] turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_i_q <= '0;
      square_q_q <= '0;
    end else if (busy_q && (back_step == StepSquareI || back_step == StepSquareQ)) begin
      if (back_step == StepSquareI) begin
        square_i_q <= mul_q[PowerWidth-1:0];
      end else begin
        square_q_q <= mul_q[PowerWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coherent_power_q <= '0;
      total_power_q    <= '0;
    end else if (busy_q && back_step == StepDotI) begin
      coherent_power_q <= square_i_q - square_q_q;
      total_power_q    <= square_i_q + square_q_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dot_q  <= '0;
      turn_q <= '0;
    end else if (busy_q) begin
      unique case (back_step)
        StepDotI:  dot_q <= mul_q[CrossWidth-1:0];
        StepDotQ:  dot_q <= dot_q + mul_q[CrossWidth-1:0];
        StepTurnA: turn_q <= mul_q[CrossWidth-1:0];
        StepTurnB: turn_q <= turn_q - mul_q[CrossWidth-1:0];
        default:   ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_lockdet_power.valid <= 1'b0;
    end else begin
      loop_lockdet_power.valid <= busy_q && step_q == StepTerm2 && loop_on_q && carrier_loop_on;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_lockdet_power.coherent <= '0;
      loop_lockdet_power.total    <= '0;
      loop_lockdet_power.dot      <= '0;
      loop_lockdet_power.turn     <= '0;
    end else if (busy_q && step_q == StepTerm2) begin
      loop_lockdet_power.coherent <= coherent_power_q;
      loop_lockdet_power.total    <= total_power_q;
      loop_lockdet_power.dot      <= dot_q;
      loop_lockdet_power.turn     <= turn_q;
    end
  end

  // ARM AGC
  logic signed [     PowerWidth:0] agc_power;
  logic signed [  PowerWidth-10:0] agc_power_scaled;
  logic signed [   PowerWidth-9:0] agc_difference;
  logic signed [AgcErrorWidth-1:0] agc_reference;
  logic        [              5:0] agc_shift;
  logic signed [     MulWidth-1:0] gain_step;
  logic signed [       MulWidth:0] gain_next;

  assign agc_power = coherent_q ? {coherent_power_q[PowerWidth-1], coherent_power_q}
                                : {1'b0, total_power_q};
  assign agc_power_scaled = (PowerWidth - 9)'(agc_power >>> 10);
  assign agc_reference = {1'b0, coherent_q ? carrier_loop_cfg.coh_ref : carrier_loop_cfg.arm_ref};
  assign agc_difference = (PowerWidth - 8)'(agc_reference) - (PowerWidth - 8)'(agc_power_scaled);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_error_q <= '0;
    end else if (busy_q && step_q == StepTurnB) begin
      // Saturate only at the operand width, since a tighter clamp would make the AGC track the median
      if (agc_difference > (PowerWidth - 8)'(2 ** (AgcErrorWidth - 1) - 1)) begin
        agc_error_q <= {1'b0, {(AgcErrorWidth - 1) {1'b1}}};
      end else if (agc_difference < -(PowerWidth - 8)'(2 ** (AgcErrorWidth - 1))) begin
        agc_error_q <= {1'b1, {(AgcErrorWidth - 1) {1'b0}}};
      end else begin
        agc_error_q <= agc_difference[AgcErrorWidth-1:0];
      end
    end
  end

  assign agc_shift = (agc_slow_q ? {1'b0, carrier_loop_cfg.agc_slow_shift}
                                 : {1'b0, carrier_loop_cfg.agc_fast_shift}) + 6'd5;
  assign gain_step = mul_q >>> agc_shift;
  assign gain_next = (MulWidth + 1)'($signed({1'b0, gain_q})) + (MulWidth + 1)'(gain_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= GainReset;
    end else if (busy_q && back_step == StepGain) begin
      if (gain_next < (MulWidth + 1)'($signed({1'b0, GainMin}))) begin
        gain_q <= GainMin;
      end else if (gain_next > (MulWidth + 1)'($signed({1'b0, GainMax}))) begin
        gain_q <= GainMax;
      end else begin
        gain_q <= gain_next[GainWidth-1:0];
      end
    end
  end

  // LOOP TERMS
  function automatic logic signed [LoopWidth-1:0] saturate_loop(logic signed [LoopWidth+4:0] value);
    if (value[LoopWidth+4:LoopWidth-1] != {6{value[LoopWidth+4]}}) begin
      return {value[LoopWidth+4], {(LoopWidth - 1) {~value[LoopWidth+4]}}};
    end
    return value[LoopWidth-1:0];
  endfunction

  function automatic logic signed [LoopWidth-1:0] add_loop(logic signed [LoopWidth-1:0] a,
                                                           logic signed [LoopWidth-1:0] b);
    return saturate_loop((LoopWidth + 5)'(a) + (LoopWidth + 5)'(b));
  endfunction

  // Pull-in bound on V1, the span of PullinBoundWidth integer bits
  localparam int unsigned BoundTop = LoopFrac + PullinBoundWidth - 1;

  function automatic logic signed [LoopWidth-1:0] bound_pullin(logic signed [LoopWidth-1:0] value);
    if (value[LoopWidth-1:BoundTop] != {(LoopWidth - BoundTop) {value[LoopWidth-1]}}) begin
      return {{(LoopWidth - BoundTop) {value[LoopWidth-1]}}, {BoundTop{~value[LoopWidth-1]}}};
    end
    return value;
  endfunction

  logic        [                  5:0] term_shift;
  logic signed [MulWidth+LoopFrac-1:0] term_wide;
  logic signed [        LoopWidth-1:0] term_aligned;
  logic signed [        LoopWidth-1:0] term1_q;
  logic signed [        LoopWidth-1:0] term2_q;
  logic signed [        LoopWidth-1:0] term3_q;

  always_comb begin
    unique case (back_step)
      StepTerm1:
      term_shift = third_order_q ? carrier_loop_cfg.track_k1_shift : carrier_loop_cfg.pull_k1_shift;
      StepTerm2:
      term_shift = third_order_q ? carrier_loop_cfg.track_k2_shift : carrier_loop_cfg.pull_k2_shift;
      default: term_shift = carrier_loop_cfg.track_k3_shift;
    endcase
  end

  assign term_wide = $signed({mul_q, {LoopFrac{1'b0}}}) >>> term_shift;
  assign term_aligned = saturate_loop((LoopWidth + 5)'(term_wide));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term1_q <= '0;
      term2_q <= '0;
      term3_q <= '0;
    end else if (busy_q && back_step >= StepTerm1 && back_step <= StepTerm3) begin
      unique case (back_step)
        StepTerm1: term1_q <= open_q ? '0 : term_aligned;
        StepTerm2: term2_q <= open_q ? '0 : term_aligned;
        default:   term3_q <= (open_q || !third_order_q) ? '0 : term_aligned;
      endcase
    end
  end

  // INTEGRATORS
  logic signed [LoopWidth-1:0] average_q;
  logic signed [LoopWidth-1:0] rate_q;  // V2
  logic signed [LoopWidth-1:0] frequency_q;  // V1
  logic signed [LoopWidth-1:0] sum_q;
  logic signed [LoopWidth-1:0] output_q;  // Y
  logic signed [LoopWidth-1:0] frequency_next;
  logic                        loop_step;

  assign loop_step = busy_q & loop_on_q & carrier_loop_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= '0;
    end else if (!carrier_loop_on) begin
      rate_q <= '0;
    end else if (loop_step && step_q == StepRate) begin
      if (!third_order_q) begin
        rate_q <= '0;
      end else begin
        rate_q <= add_loop(reset_integrators_q ? '0 : rate_q, term3_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (loop_step && step_q == StepSum) begin
      sum_q <= third_order_q ? add_loop(term2_q, rate_q) : term2_q;
    end
  end

  // The first update in track starts V1 from its average over CARRIER_VERIFY. The wide pull-in
  // loop leaves about 100 Hz rms of noise on V1 at 48.3 dB-Hz, and an error above about 250 Hz at
  // the change of order makes the narrow loop slip.
  always_comb begin
    if (reset_integrators_q) begin
      frequency_next = add_loop('0, sum_q);
    end else if (track_entry_q && average_ready_q) begin
      frequency_next = add_loop(average_q, sum_q);
    end else begin
      frequency_next = add_loop(frequency_q, sum_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frequency_q <= '0;
    end else if (!carrier_loop_on) begin
      frequency_q <= '0;
    end else if (loop_step && step_q == StepFrequency) begin
      frequency_q <= third_order_q ? frequency_next : bound_pullin(frequency_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_q <= '0;
    end else if (!carrier_loop_on) begin
      output_q <= '0;
    end else if (loop_step && step_q == StepOutput) begin
      output_q <= add_loop(frequency_q, term1_q);
    end
  end

  // FREQUENCY AVERAGE
  // A running mean whose weight halves at each power of two of the update count, held to an
  // exponential average of 2^AverageShiftMax updates once the count passes it.
  logic        [AverageCountWidth-1:0] average_count_next;
  logic        [                  3:0] average_shift;
  logic signed [     AverageWidth-1:0] average_short_q;
  logic signed [       AverageWidth:0] average_difference_q;
  logic signed [     AverageWidth-1:0] frequency_short;

  assign frequency_short = frequency_q[LoopFrac+PullinBoundWidth-1:LoopFrac-AverageFrac];
  assign average_count_next = average_count_q == '1 ? average_count_q : average_count_q + 1'b1;

  always_comb begin
    average_shift = '0;
    for (int bit_index = 0; bit_index < AverageCountWidth; bit_index++) begin
      if (average_count_next[bit_index]) begin
        average_shift = 4'(bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average_difference_q <= '0;
    end else if (loop_step && step_q == StepOutput && average_on_q) begin
      average_difference_q <= (AverageWidth + 1)'(frequency_short) - (AverageWidth + 1)'(average_short_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average_count_q <= '0;
      average_short_q <= '0;
    end else if (start && !(carrier_loop_verify_on && !carrier_loop_track_on)) begin
      average_count_q <= '0;
    end else if (loop_step && step_q == StepDoppler && average_on_q) begin
      average_count_q <= average_count_next;
      average_short_q <= average_short_q + AverageWidth'(average_difference_q >>> average_shift);
    end
  end

  assign average_q = {
    {(LoopWidth - AverageWidth - (LoopFrac - AverageFrac)) {average_short_q[AverageWidth-1]}},
    average_short_q,
    {(LoopFrac - AverageFrac) {1'b0}}
  };

  // SWEEP
  logic signed [SweepWidth-1:0] sweep_q;
  logic                         sweep_down_q;
  logic signed [  SweepWidth:0] sweep_up_next;
  logic signed [  SweepWidth:0] sweep_down_next;
  logic signed [  SweepWidth:0] sweep_high;
  logic signed [  SweepWidth:0] sweep_low;
  logic signed [  SweepWidth:0] sweep_folded;
  logic                         sweep_run;

  assign sweep_high = {carrier_loop_cfg.sweep_high[31], carrier_loop_cfg.sweep_high, 8'h00};
  assign sweep_low = {carrier_loop_cfg.sweep_low[31], carrier_loop_cfg.sweep_low, 8'h00};
  assign sweep_up_next = {sweep_q[SweepWidth-1], sweep_q} + (SweepWidth + 1)'(carrier_loop_cfg.sweep_step);
  assign sweep_down_next = {sweep_q[SweepWidth-1], sweep_q} - (SweepWidth + 1)'(carrier_loop_cfg.sweep_step);
  assign sweep_folded = {sweep_q[SweepWidth-1], sweep_q}
                      + {frequency_q[LoopWidth-1], frequency_q[LoopWidth-1:LoopFrac-SweepFrac]};
  assign sweep_run = loop_step && step_q == StepOutput && carrier_loop_sweep_state
                   && !carrier_loop_fast && !lockdet_loop_prelock && !lockdet_loop_lock;

  function automatic logic signed [SweepWidth-1:0] saturate_sweep(
      logic signed [SweepWidth:0] value);
    if (value[SweepWidth] != value[SweepWidth-1]) begin
      return {value[SweepWidth], {(SweepWidth - 1) {~value[SweepWidth]}}};
    end
    return value[SweepWidth-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q      <= '0;
      sweep_down_q <= 1'b0;
    end else if (!carrier_loop_on) begin
      sweep_q      <= '0;
      sweep_down_q <= 1'b0;
    end else if (loop_step && step_q == StepFrequency && load_q) begin
      sweep_q <= {carrier_loop_stored, {SweepFrac{1'b0}}};
    end else if (loop_step && step_q == StepFrequency && fold_q) begin
      sweep_q <= saturate_sweep(sweep_folded);
    end else if (sweep_run) begin
      if (!sweep_down_q) begin
        if (sweep_up_next > sweep_high) begin
          sweep_down_q <= 1'b1;
          sweep_q      <= saturate_sweep(sweep_down_next);
        end else begin
          sweep_q <= saturate_sweep(sweep_up_next);
        end
      end else begin
        if (sweep_down_next < sweep_low) begin
          sweep_down_q <= 1'b0;
          sweep_q      <= saturate_sweep(sweep_up_next);
        end else begin
          sweep_q <= saturate_sweep(sweep_down_next);
        end
      end
    end
  end

  assign loop_carrier_sweep_step = sweep_run;

  // DOPPLER WORD
  logic signed [         LoopWidth:0] doppler_wide;
  logic signed [LoopWidth-LoopFrac:0] doppler_integer;

  assign doppler_wide = {sweep_q[SweepWidth-1], sweep_q, {(LoopFrac - SweepFrac) {1'b0}}}
                      + {output_q[LoopWidth-1], output_q};
  assign doppler_integer = (LoopWidth - LoopFrac + 1)'(doppler_wide >>> LoopFrac);
  assign loop_carrier_doppler_load = loop_step && step_q == StepDoppler;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_chain_doppler <= '0;
    end else if (!carrier_loop_on) begin
      carrier_chain_doppler <= carrier_loop_fast ? carrier_loop_stored : '0;
    end else if (loop_carrier_doppler_load) begin
      if (doppler_integer[LoopWidth-LoopFrac] != doppler_integer[LoopWidth-LoopFrac-1]) begin
        carrier_chain_doppler <= {
          doppler_integer[LoopWidth-LoopFrac],
          {(DopplerWidth - 1) {~doppler_integer[LoopWidth-LoopFrac]}}
        };
      end else begin
        carrier_chain_doppler <= doppler_integer[DopplerWidth-1:0];
      end
    end
  end

endmodule
