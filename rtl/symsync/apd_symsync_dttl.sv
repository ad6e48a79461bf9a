// Data-transition tracking loop, amplitude gain and soft symbols on the in-phase prompt.
module apd_symsync_dttl
  import apd_pkg::*;
  import apd_symsync_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            sample_valid,
    input  window_flags_t                   sample_flags,
    input  logic signed   [PromptWidth-1:0] sample_re,
    input  logic                            sample_parity,
    input  logic                            hsym_second,
    input  logic                            gain_run,             // CARRIER_TRACK and later
    input  logic                            dttl_run,             // SYMBOL_SYNC and DATA_VALID
    input  logic                            data_valid,           // DATA_VALID
    input  logic                            restart,
    input  logic          [            3:0] arm_shift,
    input  logic          [            3:0] lock_shift,
    input  logic          [           15:0] lock_thresh,
    input  logic          [            7:0] amp_ref,
    input  logic          [            3:0] amp_shift,
    output loop_error_t                     dttl_error,
    output logic                            boundary_valid,       // pulse per strobe while dttl_run
    output logic                            boundary_parity,
    output logic                            boundary_transition,
    output logic                            lock,
    output logic          [MetricWidth-1:0] lock_metric,
    output logic          [  GainWidth-1:0] gain,
    output symbol_t                         symbol
);

  localparam int unsigned ProductWidth = ArmWordWidth + GainWidth + 1;
  localparam logic signed [ArmWordWidth-1:0] WordMax = {1'b0, {(ArmWordWidth - 1) {1'b1}}};

  logic unused_flags;
  assign unused_flags = ^{sample_flags.a_in, sample_flags.a_last, sample_flags.b1_in,
                          sample_flags.b1_last, sample_flags.b2_in, sample_flags.b2_last,
                          sample_flags.c_in, sample_flags.c_last};

  // SATURATION HELPERS
  function automatic logic signed [ArmWordWidth-1:0] word_saturate(
      input logic signed [ArmWidth+1:0] value);
    if (value > (ArmWidth + 2)'(WordMax)) return WordMax;
    if (value < -(ArmWidth + 2)'(WordMax)) return -WordMax;
    return value[ArmWordWidth-1:0];
  endfunction

  function automatic logic signed [ArmWidth-1:0] arm_add(
      input logic signed [ArmWidth-1:0] total, input logic signed [PromptWidth-1:0] value);
    logic signed [ArmWidth:0] wide;
    wide = {total[ArmWidth-1], total} + (ArmWidth + 1)'(value);
    if (wide[ArmWidth] != wide[ArmWidth-1]) begin
      return wide[ArmWidth] ? {1'b1, {(ArmWidth - 1) {1'b0}}} : {1'b0, {(ArmWidth - 1) {1'b1}}};
    end
    return wide[ArmWidth-1:0];
  endfunction

  function automatic logic signed [MetricWidth-1:0] metric_saturate(
      input logic signed [ProductWidth-1:0] value);
    if (value > ProductWidth'(32767)) return 16'sd32767;
    if (value < -ProductWidth'(32767)) return -16'sd32767;
    return value[MetricWidth-1:0];
  endfunction

  // IN-PHASE ARMS
  logic signed [    ArmWidth-1:0] in_sum_q;
  logic signed [    ArmWidth-1:0] mid_sum_q;
  logic signed [    ArmWidth-1:0] in_next;
  logic signed [    ArmWidth-1:0] mid_next;
  logic signed [    ArmWidth-1:0] full_sum_q;
  logic signed [    ArmWidth-1:0] full_next;
  logic signed [ArmWordWidth-1:0] full_word_q;
  logic signed [ArmWordWidth-1:0] full_use_q;
  logic signed [ArmWordWidth-1:0] in_word_q;
  logic signed [ArmWordWidth-1:0] in_old_word_q;
  logic signed [ArmWordWidth-1:0] mid_word_q;
  logic signed [ArmWordWidth-1:0] mid_use_q;
  logic                           old_parity_q;
  logic                           emit_symbol_q;
  logic                           start_q;

  assign in_next   = arm_add(in_sum_q, sample_re);
  assign mid_next  = sample_flags.m_in ? arm_add(mid_sum_q, sample_re) : mid_sum_q;
  assign full_next = arm_add(full_sum_q, sample_re);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sum_q   <= '0;
      mid_sum_q  <= '0;
      full_sum_q <= '0;
    end else if (sample_valid) begin
      in_sum_q   <= sample_flags.strobe ? '0 : in_next;
      mid_sum_q  <= sample_flags.m_last ? '0 : mid_next;
      full_sum_q <= sample_flags.h_last ? '0 : full_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_word_q <= '0;
    end else if (sample_valid && sample_flags.h_last) begin
      full_word_q <= word_saturate((ArmWidth + 2)'(full_next) >>> arm_shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_word_q <= '0;
    end else if (sample_valid && sample_flags.m_last) begin
      mid_word_q <= word_saturate((ArmWidth + 2)'(mid_next) >>> arm_shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_word_q     <= '0;
      in_old_word_q <= '0;
      mid_use_q     <= '0;
      full_use_q    <= '0;
      old_parity_q  <= 1'b0;
      emit_symbol_q <= 1'b0;
    end else if (sample_valid && sample_flags.strobe) begin
      in_word_q     <= word_saturate((ArmWidth + 2)'(in_next) >>> arm_shift);
      in_old_word_q <= in_word_q;
      mid_use_q     <= mid_word_q;
      full_use_q    <= full_word_q;
      old_parity_q  <= sample_parity;
      emit_symbol_q <= hsym_second && data_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= sample_valid && sample_flags.strobe;
    end
  end

  // BOUNDARY DECISION
  logic has_transition;
  logic boundary_valid_q;
  logic boundary_parity_q;
  logic boundary_transition_q;

  assign has_transition = in_old_word_q[ArmWordWidth-1] != in_word_q[ArmWordWidth-1];

  // old_parity_q already holds the half that just ended, so the boundary
  // between the previous half and this one takes the opposite parity.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_valid_q      <= 1'b0;
      boundary_parity_q     <= 1'b0;
      boundary_transition_q <= 1'b0;
    end else begin
      boundary_valid_q <= start_q && dttl_run;
      if (start_q) begin
        boundary_parity_q     <= ~old_parity_q;
        boundary_transition_q <= has_transition;
      end
    end
  end

  // SHARED MULTIPLIER
  // Tags 0 to 3 are the loop error, the lock term, the level and the soft symbol.
  logic        [             2:0] sequence_q;
  logic signed [ArmWordWidth-1:0] operand;
  logic signed [ArmWordWidth-1:0] mul_a_q;
  logic        [             1:0] mul_tag_q;
  logic                           mul_valid_q;
  logic signed [ProductWidth-1:0] product_q;
  logic        [             1:0] product_tag_q;
  logic                           product_valid_q;
  logic        [   GainWidth-1:0] gain_use_q;
  logic        [GainRegWidth-1:0] gain_reg_q;
  logic signed [ArmWordWidth-1:0] in_magnitude;
  logic signed [ArmWordWidth-1:0] full_magnitude;
  logic signed [    ArmWidth+1:0] lock_difference;
  logic signed [    ArmWidth+1:0] soft_difference;

  assign in_magnitude = in_word_q[ArmWordWidth-1] ? -in_word_q : in_word_q;
  assign full_magnitude = full_use_q[ArmWordWidth-1] ? -full_use_q : full_use_q;
  assign lock_difference = (ArmWidth + 2)'(in_magnitude) - (ArmWidth + 2)'(full_magnitude);
  assign soft_difference = (ArmWidth + 2)'(in_old_word_q) - (ArmWidth + 2)'(in_word_q);

  always_comb begin
    unique case (sequence_q[1:0])
      2'd0: operand = in_old_word_q[ArmWordWidth-1] ? -mid_use_q : mid_use_q;
      2'd1: operand = word_saturate(lock_difference);
      2'd2: operand = in_magnitude;
      default: operand = word_saturate(soft_difference);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_q <= '0;
    end else if (start_q) begin
      sequence_q <= 3'd4;
    end else if (sequence_q != 3'd0) begin
      sequence_q <= sequence_q + 3'd1;
    end
  end

  // sequence_q runs 4, 5, 6, 7 and its low bits give the tag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_a_q     <= '0;
      mul_tag_q   <= '0;
      mul_valid_q <= 1'b0;
      gain_use_q  <= '0;
    end else begin
      mul_valid_q <= sequence_q[2];
      if (sequence_q[2]) begin
        mul_a_q   <= operand;
        mul_tag_q <= sequence_q[1:0];
      end
      if (start_q) gain_use_q <= gain_reg_q[GainRegWidth-1-:GainWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q       <= '0;
      product_tag_q   <= '0;
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= mul_valid_q;
      if (mul_valid_q) begin
        product_q     <= ProductWidth'(mul_a_q) * ProductWidth'(signed'({1'b0, gain_use_q}));
        product_tag_q <= mul_tag_q;
      end
    end
  end

  // LOOP ERROR
  // The error word is rounded, because a truncated word carries a mean of
  // -0.5 LSB that the loop integrator turns into a timing offset.
  loop_error_t                    dttl_error_q;
  logic signed [ProductWidth-1:0] product_rounded;

  assign product_rounded = (product_q + ProductWidth'(2048)) >>> 12;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dttl_error_q <= '0;
    end else begin
      dttl_error_q.valid <= product_valid_q && (product_tag_q == 2'd0) && dttl_run;
      if (product_valid_q && (product_tag_q == 2'd0)) begin
        dttl_error_q.value <= boundary_transition_q ? metric_saturate(product_rounded) : '0;
      end
    end
  end

  // LOCK METRIC
  // The average keeps 8 fraction bits, or steps under 2^lock_shift would vanish.
  localparam int unsigned AverageWidth = MetricWidth + 8;

  logic signed [AverageWidth-1:0] metric_q;
  logic signed [ MetricWidth-1:0] lock_term_q;
  logic                           lock_term_valid_q;
  logic signed [AverageWidth-1:0] metric_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_term_q       <= '0;
      lock_term_valid_q <= 1'b0;
    end else begin
      lock_term_valid_q <= product_valid_q && (product_tag_q == 2'd1);
      if (product_valid_q && (product_tag_q == 2'd1)) begin
        lock_term_q <= metric_saturate(product_q >>> 12);
      end
    end
  end

  assign metric_step = AverageWidth'((((AverageWidth + 1)'(lock_term_q) <<< 8) -
      (AverageWidth + 1)'(metric_q)) >>> lock_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric_q <= '0;
    end else if (restart || !dttl_run) begin
      metric_q <= '0;
    end else if (lock_term_valid_q) begin
      metric_q <= metric_q + metric_step;
    end
  end

  // AMPLITUDE GAIN
  logic        [             7:0] level_q;
  logic                           level_valid_q;
  logic signed [            16:0] gain_step;
  logic signed [GainRegWidth+1:0] gain_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q       <= '0;
      level_valid_q <= 1'b0;
    end else begin
      level_valid_q <= product_valid_q && (product_tag_q == 2'd2) && gain_run;
      if (product_valid_q && (product_tag_q == 2'd2)) begin
        level_q <= (product_q >>> 15) > ProductWidth'(255) ? 8'd255 : 8'(product_q >>> 15);
      end
    end
  end

  assign gain_step = ((17'(signed'({1'b0, amp_ref})) - 17'(signed'({1'b0, level_q}))) <<< 8) >>>
      amp_shift;
  assign gain_sum = (GainRegWidth + 2)'(signed'({1'b0, gain_reg_q})) + (GainRegWidth + 2)'(gain_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_reg_q <= GainRegWidth'(1) << 16;
    end else if (level_valid_q) begin
      if (gain_sum < (GainRegWidth + 2)'(256)) begin
        gain_reg_q <= GainRegWidth'(256);
      end else if (gain_sum > (GainRegWidth + 2)'({GainRegWidth{1'b1}})) begin
        gain_reg_q <= {GainRegWidth{1'b1}};
      end else begin
        gain_reg_q <= gain_sum[GainRegWidth-1:0];
      end
    end
  end

  // SOFT SYMBOL
  logic signed [ProductWidth-1:0] soft_rounded;
  symbol_t symbol_q;

  assign soft_rounded = (product_q + ProductWidth'(32768)) >>> 16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_q <= '0;
    end else begin
      symbol_q.valid <= product_valid_q && (product_tag_q == 2'd3) && emit_symbol_q;
      if (product_valid_q && (product_tag_q == 2'd3) && emit_symbol_q) begin
        if (soft_rounded > ProductWidth'(SoftMax)) begin
          symbol_q.value <= SoftWidth'(SoftMax);
        end else if (soft_rounded < -ProductWidth'(SoftMax)) begin
          symbol_q.value <= -SoftWidth'(SoftMax);
        end else begin
          symbol_q.value <= soft_rounded[SoftWidth-1:0];
        end
      end
    end
  end

  assign dttl_error = dttl_error_q;
  assign boundary_valid = boundary_valid_q;
  assign boundary_parity = boundary_parity_q;
  assign boundary_transition = boundary_transition_q;
  assign lock = dttl_run && (signed'(metric_q[AverageWidth-1:8]) >= signed'(lock_thresh));
  assign lock_metric = metric_q[AverageWidth-1:8];
  assign gain = gain_reg_q[GainRegWidth-1-:GainWidth];
  assign symbol = symbol_q;

endmodule
