// Noncoherent half-symbol timing detector with window scan and transition statistics.
module apd_symsync_timing
  import apd_pkg::*;
  import apd_symsync_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           sample_valid,
    input  window_flags_t                  sample_flags,
    input  prompt_cplx_t                   sample,
    input  logic                           loop_run,       // noncoherent loop may steer
    input  logic                           scan_allowed,   // long half-symbols, every block
    input  logic                           pullin,         // CODE_PULLIN
    input  logic                           track_range,    // CODE_PULLIN to CARRIER_TRACK
    input  logic                           restart,        // entry to CODE_PULLIN
    input  logic                           keep_settled,   // restart with the blocks passed
    input  logic          [          11:0] scan_len,
    input  logic          [          15:0] notrans_len,
    input  logic          [          15:0] settle_len,
    input  logic          [          15:0] settle_thresh,
    output loop_error_t                    timing_error,
    output logic                           scan_step,
    output logic                           settled,
    output logic                           no_transition,
    output logic          [ErrorWidth-1:0] error_average
);

  localparam int unsigned FormWidth = SegmentWidth + 3;
  localparam int unsigned DivideSteps = ErrorWidth - 1;

  logic unused_flags;
  assign unused_flags = ^{sample_flags.strobe, sample_flags.m_in, sample_flags.m_last,
                          sample_flags.h_last};

  // SEGMENT ACCUMULATORS
  function automatic logic signed [SegmentWidth-1:0] add_saturate(
      input logic signed [SegmentWidth-1:0] total, input logic signed [PromptWidth-1:0] value);
    logic signed [SegmentWidth:0] wide;
    wide = {total[SegmentWidth-1], total} + (SegmentWidth + 1)'(value);
    if (wide[SegmentWidth] != wide[SegmentWidth-1]) begin
      return wide[SegmentWidth] ? {1'b1, {(SegmentWidth - 1) {1'b0}}} :
          {1'b0, {(SegmentWidth - 1) {1'b1}}};
    end
    return wide[SegmentWidth-1:0];
  endfunction

  function automatic segment_t segment_next(input segment_t total, input logic member,
                                            input prompt_cplx_t value);
    segment_t result;
    result = total;
    if (member) begin
      result.re = add_saturate(total.re, value.re);
      result.im = add_saturate(total.im, value.im);
    end
    return result;
  endfunction

  segment_t a_sum_q, b1_sum_q, b2_sum_q, c_sum_q;
  segment_t a_hold_q, b1_hold_q, b2_hold_q, c_hold_q;
  segment_t a_next, b1_next, b2_next, c_next;
  logic c_close_q;

  assign a_next  = segment_next(a_sum_q, sample_flags.a_in, sample);
  assign b1_next = segment_next(b1_sum_q, sample_flags.b1_in, sample);
  assign b2_next = segment_next(b2_sum_q, sample_flags.b2_in, sample);
  assign c_next  = segment_next(c_sum_q, sample_flags.c_in, sample);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_sum_q  <= '0;
      b1_sum_q <= '0;
      b2_sum_q <= '0;
      c_sum_q  <= '0;
    end else if (sample_valid) begin
      a_sum_q  <= sample_flags.a_last ? '0 : a_next;
      b1_sum_q <= sample_flags.b1_last ? '0 : b1_next;
      b2_sum_q <= sample_flags.b2_last ? '0 : b2_next;
      c_sum_q  <= sample_flags.c_last ? '0 : c_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_hold_q  <= '0;
      b1_hold_q <= '0;
      b2_hold_q <= '0;
    end else if (sample_valid) begin
      if (sample_flags.a_last) a_hold_q <= a_next;
      if (sample_flags.b1_last) b1_hold_q <= b1_next;
      if (sample_flags.b2_last) b2_hold_q <= b2_next;
    end
  end

  // The processor reads the holds directly. Outside a scan step A of the next
  // boundary closes at least half a quarter after C, and the boundary measured
  // across a step mixes two positions in any case.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_hold_q <= '0;
    end else if (sample_valid && sample_flags.c_last) begin
      c_hold_q <= c_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_close_q <= 1'b0;
    end else begin
      c_close_q <= sample_valid && sample_flags.c_last;
    end
  end

  // PROCESSOR SEQUENCE
  typedef enum logic [2:0] {
    StepIdle,
    StepForm,
    StepShift,
    StepMultiply,
    StepDivide,
    StepDone
  } step_e;

  step_e step_q;
  logic [4:0] count_q;

  logic signed [FormWidth-1:0] form_q[8];  // X, Y, S, D as re, im pairs

  logic signed [WordWidth-1:0] mul_a_q;
  logic signed [2*WordWidth-1:0] product;
  logic [1:0] mul_tag_q;  // energy index
  logic mul_valid_q;
  logic [EnergyWidth-1:0] energy_q[4];  // X, Y, sum, difference

  logic [EnergyWidth:0] remainder_q;
  logic [EnergyWidth-1:0] divisor_q;
  logic [ErrorWidth-2:0] quotient_q;
  logic negative_q;

  logic pass_q;  // 0 divides the X and Y energies, 1 the difference and sum energies

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q  <= StepIdle;
      count_q <= '0;
      pass_q  <= 1'b0;
    end else begin
      unique case (step_q)
        StepIdle: if (c_close_q) step_q <= StepForm;
        StepForm: step_q <= StepShift;
        StepShift: begin
          step_q  <= StepMultiply;
          count_q <= '0;
        end
        StepMultiply: begin
          count_q <= count_q + 5'd1;
          if (count_q == 5'd10) begin
            step_q  <= StepDivide;
            count_q <= '0;
            pass_q  <= 1'b0;
          end
        end
        StepDivide: begin
          count_q <= count_q + 5'd1;
          if (count_q == 5'(DivideSteps)) begin
            count_q <= '0;
            pass_q  <= 1'b1;
            if (pass_q) step_q <= StepDone;
          end
        end
        default:  step_q <= StepIdle;
      endcase
    end
  end

  // FORM X, Y, S, D
  // The timing error is Re(W* M) for the outer difference W = A - C and the
  // middle window M = B1 + B2, formed as |W + 2M|^2 - |W - 2M|^2 so that the
  // energy multiplier and divider serve it unchanged.
  function automatic logic signed [FormWidth-1:0] widen(input logic signed [SegmentWidth-1:0] v);
    return FormWidth'(v);
  endfunction

  logic signed [FormWidth-1:0] outer_re;
  logic signed [FormWidth-1:0] outer_im;
  logic signed [FormWidth-1:0] middle_re;
  logic signed [FormWidth-1:0] middle_im;
  logic signed [FormWidth-1:0] before_re;
  logic signed [FormWidth-1:0] before_im;
  logic signed [FormWidth-1:0] after_re;
  logic signed [FormWidth-1:0] after_im;

  assign outer_re  = widen(a_hold_q.re) - widen(c_hold_q.re);
  assign outer_im  = widen(a_hold_q.im) - widen(c_hold_q.im);
  assign middle_re = (widen(b1_hold_q.re) + widen(b2_hold_q.re)) <<< 1;
  assign middle_im = (widen(b1_hold_q.im) + widen(b2_hold_q.im)) <<< 1;
  assign before_re = widen(a_hold_q.re) + widen(b1_hold_q.re);
  assign before_im = widen(a_hold_q.im) + widen(b1_hold_q.im);
  assign after_re  = widen(b2_hold_q.re) + widen(c_hold_q.re);
  assign after_im  = widen(b2_hold_q.im) + widen(c_hold_q.im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 8; i++) form_q[i] <= '0;
    end else if (step_q == StepForm) begin
      form_q[0] <= outer_re + middle_re;
      form_q[1] <= outer_im + middle_im;
      form_q[2] <= outer_re - middle_re;
      form_q[3] <= outer_im - middle_im;
      form_q[4] <= before_re + after_re;
      form_q[5] <= before_im + after_im;
      form_q[6] <= before_re - after_re;
      form_q[7] <= before_im - after_im;
    end
  end

  // COMMON SHIFT
  logic [FormWidth-2:0] magnitude_any;
  logic [4:0] top_bit;
  logic [4:0] shift_q;

  always_comb begin
    magnitude_any = '0;
    for (int i = 0; i < 8; i++) begin
      magnitude_any = magnitude_any | (form_q[i][FormWidth-2:0] ^ {(FormWidth - 1) {form_q[i][FormWidth-1]}});
    end
    top_bit = '0;
    for (int b = 0; b < FormWidth - 1; b++) begin
      if (magnitude_any[b]) top_bit = 5'(b);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else if (step_q == StepShift) begin
      shift_q <= (top_bit > 5'(WordWidth - 2)) ? top_bit - 5'(WordWidth - 2) : '0;
    end
  end

  // PRODUCTS
  // One shifter normalizes the components as they enter the multiplier.
  // Every product is a square, word i goes to energy i / 2.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_a_q     <= '0;
      mul_tag_q   <= '0;
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= (step_q == StepMultiply) && (count_q < 5'd8);
      if ((step_q == StepMultiply) && (count_q < 5'd8)) begin
        mul_tag_q <= count_q[2:1];
        mul_a_q   <= WordWidth'(form_q[count_q[2:0]] >>> shift_q);
      end
    end
  end

  logic signed [2*WordWidth-1:0] product_q;
  logic [1:0] product_tag_q;
  logic product_valid_q;

  assign product = mul_a_q * mul_a_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q       <= '0;
      product_tag_q   <= '0;
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= mul_valid_q;
      if (mul_valid_q) begin
        product_q     <= product;
        product_tag_q <= mul_tag_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 4; i++) energy_q[i] <= '0;
    end else if (step_q == StepShift) begin
      for (int i = 0; i < 4; i++) energy_q[i] <= '0;
    end else if (product_valid_q) begin
      energy_q[product_tag_q] <= energy_q[product_tag_q] + EnergyWidth'(unsigned'(product_q));
    end
  end

  // DIVIDE
  // Count 0 loads the operands, counts 1 to 15 each produce one quotient bit.
  // Pass 0 forms the timing error, pass 1 the transition ratio.
  logic [EnergyWidth-1:0] numerator_first;
  logic [EnergyWidth-1:0] numerator_second;
  logic [  EnergyWidth:0] remainder_shifted;
  logic [  EnergyWidth:0] difference;
  logic                   saturate_q;
  logic                   zero_q;

  assign numerator_first = pass_q ? energy_q[3] : energy_q[0];
  assign numerator_second = pass_q ? energy_q[2] : energy_q[1];
  assign remainder_shifted = remainder_q << 1;
  assign difference = remainder_shifted - {1'b0, divisor_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q <= '0;
      divisor_q   <= '0;
      quotient_q  <= '0;
      negative_q  <= 1'b0;
      saturate_q  <= 1'b0;
      zero_q      <= 1'b0;
    end else if (step_q == StepDivide) begin
      if (count_q == 5'd0) begin
        negative_q <= numerator_first < numerator_second;
        remainder_q <= (numerator_first < numerator_second) ?
            {1'b0, numerator_second - numerator_first} : {1'b0, numerator_first - numerator_second};
        divisor_q <= numerator_first + numerator_second;
        saturate_q <= (numerator_first == '0) || (numerator_second == '0);
        zero_q <= (numerator_first == '0) && (numerator_second == '0);
        quotient_q <= '0;
      end else begin
        if (!difference[EnergyWidth]) begin
          remainder_q <= difference;
          quotient_q  <= {quotient_q[ErrorWidth-3:0], 1'b1};
        end else begin
          remainder_q <= remainder_shifted;
          quotient_q  <= {quotient_q[ErrorWidth-3:0], 1'b0};
        end
      end
    end
  end

  // QUOTIENT WORDS
  logic signed [ErrorWidth-1:0] quotient_value;
  logic signed [ErrorWidth-1:0] error_value_q;
  logic signed [ErrorWidth-1:0] ratio_value;

  always_comb begin
    if (zero_q) begin
      quotient_value = '0;
    end else if (saturate_q) begin
      quotient_value = negative_q ? -ErrorWidth'(signed'({1'b0, {(ErrorWidth - 1) {1'b1}}})) :
          {1'b0, {(ErrorWidth - 1) {1'b1}}};
    end else begin
      quotient_value = negative_q ? -{1'b0, quotient_q} : {1'b0, quotient_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_value_q <= '0;
    end else if ((step_q == StepDivide) && pass_q && (count_q == 5'd0)) begin
      error_value_q <= quotient_value;
    end
  end

  // The pass 0 result is taken while pass 1 loads, and the pass 1 result is
  // complete in StepDone.
  assign ratio_value = quotient_value;

  logic boundary_done;
  assign boundary_done = (step_q == StepDone);

  loop_error_t timing_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_error_q <= '0;
    end else begin
      timing_error_q.valid <= boundary_done && loop_run;
      if (boundary_done) timing_error_q.value <= error_value_q;
    end
  end

  // ERROR AVERAGE
  localparam int unsigned AverageWidth = ErrorWidth + 8;

  logic signed [AverageWidth-1:0] average_q;
  logic signed [AverageWidth-1:0] average_step;
  logic signed [  ErrorWidth-1:0] average_value;

  assign average_step = AverageWidth'((((AverageWidth + 1)'(error_value_q) <<< 8) -
      (AverageWidth + 1)'(average_q)) >>> SettleAverageShift);
  assign average_value = average_q[AverageWidth-1:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average_q <= '0;
    end else if (restart) begin
      average_q <= '0;
    end else if (boundary_done) begin
      average_q <= average_q + average_step;
    end
  end

  // SETTLE TEST
  // Over a block the error sum is compared with a fraction of the sum of
  // error magnitudes, which scales with the noise. At any C/N0 the block then
  // passes only when the mean error is within a fixed number of its own
  // standard deviations of zero. Two blocks in a row must pass, so that a
  // loop overshoot crossing zero inside one block is not taken as settled.
  // The error also has zero mean midway between boundaries, where the loop
  // can rest for a long time at low C/N0. A block therefore passes only when
  // its transition ratios sum above zero, which they do not there.
  localparam int unsigned SumWidth = ErrorWidth + 16;
  localparam int unsigned ProductWidth = SumWidth + 16;

  logic        [            15:0] settle_count_q;
  logic signed [    SumWidth-1:0] error_sum_q;
  logic        [    SumWidth-1:0] magnitude_sum_q;
  logic signed [    SumWidth-1:0] error_sum_next;
  logic        [    SumWidth-1:0] magnitude_sum_next;
  logic signed [    SumWidth-1:0] ratio_sum_q;
  logic signed [    SumWidth-1:0] ratio_sum_next;
  logic                           ratio_positive_q;
  logic        [  ErrorWidth-1:0] error_magnitude;
  logic        [    SumWidth-1:0] sum_magnitude_q;
  logic        [    SumWidth-1:0] magnitude_total_q;
  logic        [ProductWidth-1:0] bound_q;
  logic        [             4:0] multiply_count_q;
  logic                           multiply_busy_q;
  logic                           settle_end;
  logic        [             1:0] settle_pass_q;
  logic                           transitions_seen_q;
  logic                           scan_step_q;

  assign error_magnitude = error_value_q[ErrorWidth-1] ? -error_value_q : error_value_q;
  assign error_sum_next = error_sum_q + SumWidth'(error_value_q);
  assign magnitude_sum_next = magnitude_sum_q + SumWidth'(error_magnitude);
  assign ratio_sum_next = ratio_sum_q + SumWidth'(ratio_value);
  assign settle_end = boundary_done && (settle_count_q + 16'd1 >= settle_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q  <= '0;
      error_sum_q     <= '0;
      magnitude_sum_q <= '0;
      ratio_sum_q     <= '0;
    end else if (restart || scan_step_q || settle_end) begin
      settle_count_q  <= '0;
      error_sum_q     <= '0;
      magnitude_sum_q <= '0;
      ratio_sum_q     <= '0;
    end else if (boundary_done) begin
      settle_count_q  <= settle_count_q + 16'd1;
      error_sum_q     <= error_sum_next;
      magnitude_sum_q <= magnitude_sum_next;
      ratio_sum_q     <= ratio_sum_next;
    end
  end

  // Bound settle_thresh * magnitude sum, one multiplier bit per cycle from the top
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_magnitude_q   <= '0;
      magnitude_total_q <= '0;
      ratio_positive_q  <= 1'b0;
      bound_q           <= '0;
      multiply_count_q  <= '0;
      multiply_busy_q   <= 1'b0;
    end else if (restart || scan_step_q) begin
      multiply_busy_q <= 1'b0;
    end else if (settle_end) begin
      sum_magnitude_q   <= error_sum_next[SumWidth-1] ? SumWidth'(-error_sum_next) :
          SumWidth'(error_sum_next);
      magnitude_total_q <= magnitude_sum_next;
      ratio_positive_q <= ratio_sum_next > 0;
      bound_q <= '0;
      multiply_count_q <= 5'd15;
      multiply_busy_q <= 1'b1;
    end else if (multiply_busy_q) begin
      bound_q <= (bound_q << 1) +
          (settle_thresh[multiply_count_q[3:0]] ? ProductWidth'(magnitude_total_q) : '0);
      multiply_count_q <= multiply_count_q - 5'd1;
      if (multiply_count_q == 5'd0) multiply_busy_q <= 1'b0;
    end
  end

  logic settle_decide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_decide_q <= 1'b0;
    end else begin
      settle_decide_q <= multiply_busy_q && (multiply_count_q == 5'd0) && !restart && !scan_step_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_pass_q <= '0;
    end else if (restart || scan_step_q) begin
      settle_pass_q <= {2{keep_settled}};
    end else if (settle_decide_q) begin
      settle_pass_q <= {
        settle_pass_q[0], ratio_positive_q && ({sum_magnitude_q, 16'd0} <= bound_q)
      };
    end
  end

  // TRANSITION BLOCKS, SCAN AND NO-TRANSITION
  localparam int unsigned BlockSumWidth = ErrorWidth + 12;

  logic        [             11:0] block_count_q;
  logic signed [BlockSumWidth-1:0] block_sum_q;
  logic signed [BlockSumWidth-1:0] block_next;
  logic        [             16:0] notrans_count_q;
  logic                            notrans_q;
  logic        [             17:0] notrans_twice;
  logic                            scan_late;
  logic                            block_end;
  logic                            block_has_transitions;

  assign block_next = block_sum_q + BlockSumWidth'(ratio_value);
  assign block_end = boundary_done && (block_count_q + 12'd1 >= scan_len);
  assign block_has_transitions = block_next > 0;

  // Short half-symbols scan only from half of notrans_len on. A pull-in that
  // starts near midway between boundaries can go that long without a
  // transition, and the no-transition flag would then stop the loop there.
  assign notrans_twice = {notrans_count_q + {5'd0, scan_len}, 1'b0};
  assign scan_late = notrans_twice >= {2'd0, notrans_len};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count_q      <= '0;
      block_sum_q        <= '0;
      transitions_seen_q <= 1'b0;
      notrans_count_q    <= '0;
      scan_step_q        <= 1'b0;
    end else if (restart) begin
      block_count_q      <= '0;
      block_sum_q        <= '0;
      transitions_seen_q <= keep_settled;
      notrans_count_q    <= '0;
      scan_step_q        <= 1'b0;
    end else begin
      scan_step_q <= block_end && !block_has_transitions && loop_run && (scan_allowed || scan_late);
      if (block_end) begin
        block_count_q      <= '0;
        block_sum_q        <= '0;
        transitions_seen_q <= block_has_transitions;
        if (block_has_transitions) begin
          notrans_count_q <= '0;
        end else if (!notrans_count_q[16]) begin
          notrans_count_q <= notrans_count_q + {5'd0, scan_len};
        end
      end else if (boundary_done) begin
        block_count_q <= block_count_q + 12'd1;
        block_sum_q   <= block_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notrans_q <= 1'b0;
    end else if (!track_range) begin
      notrans_q <= 1'b0;
    end else if (pullin && (notrans_count_q >= {1'b0, notrans_len})) begin
      notrans_q <= 1'b1;
    end
  end

  assign timing_error = timing_error_q;
  assign scan_step = scan_step_q;
  assign settled = track_range && (&settle_pass_q) && transitions_seen_q;
  assign no_transition = notrans_q && track_range;
  assign error_average = average_value;

endmodule
