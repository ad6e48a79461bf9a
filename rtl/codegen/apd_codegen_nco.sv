// Code NCO with its rate sum, half-chip length divider and edge distances.
module apd_codegen_nco
  import apd_pkg::*;
  import apd_codegen_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic mode_nco_restart,
    input logic mode_nco_divide,  // recompute the half-chip length
    input logic mode_nco_coast,  // run at the coast rate alone
    input logic input_nco_valid,  // sample accepted outside IDLE
    input logic [CodeNcoWidth-1:0] hostif_nco_chip_rate,
    input logic signed [CodeOffsetWidth-1:0] acq_nco_bin,
    input logic signed [CodeOffsetWidth-1:0] dll_nco_loop,
    input logic signed [CodeOffsetWidth-1:0] dll_nco_aid,
    input logic signed [CodeOffsetWidth-1:0] coast_nco_rate_q,
    output logic nco_chips_step_q,  // carry for the next sample
    output edge_distance_t nco_shape_distance_q,
    output logic nco_chips_ready_q,  // distances hold for both parities
    output logic signed [CodeOffsetWidth-1:0] nco_status_offset_q,
    output logic nco_coast_valid  // new offset in nco_status_offset_q
);

  localparam int unsigned Stages = 9;
  localparam int unsigned LowWidth = CodeNcoWidth / 2;
  localparam int unsigned HighWidth = CodeNcoWidth - LowWidth;
  localparam int unsigned DivStepWidth = $clog2(HalfChipLenWidth / 2);
  localparam int unsigned DivisorWidth = 20;
  localparam logic signed [CodeOffsetWidth-1:0] OffsetMax = {1'b0, {(CodeOffsetWidth - 1) {1'b1}}};
  localparam logic signed [CodeOffsetWidth-1:0] OffsetMin = {1'b1, {(CodeOffsetWidth - 1) {1'b0}}};

  logic        [          Stages-1:0] stage_q;
  logic signed [ CodeOffsetWidth-1:0] bin_q;
  logic signed [ CodeOffsetWidth-1:0] loop_q;
  logic signed [ CodeOffsetWidth-1:0] aid_q;
  logic signed [  OffsetSumWidth-1:0] partial_q;
  logic signed [  OffsetSumWidth-1:0] offset_q;
  logic        [        LowWidth-1:0] total_low_q;
  logic                               total_carry_q;
  logic signed [       HighWidth+1:0] total_high_q;
  logic        [    CodeNcoWidth-1:0] inc_q;
  logic        [        LowWidth-1:0] acc_low_q;
  logic                               acc_carry_q;
  logic        [    CodeNcoWidth-1:0] acc_q;
  logic        [HalfChipLenWidth-1:0] half_chip_len_q;
  logic        [   DistanceWidth-1:0] product_q;

  logic        [          LowWidth:0] total_low_sum;
  logic signed [       HighWidth+1:0] total_high_sum;
  logic        [          LowWidth:0] acc_low_sum;
  logic        [         HighWidth:0] acc_high_sum;
  logic        [   DistanceWidth-1:0] half_chip_len_wide;
  logic                               distance_en;
  logic        [   DistanceWidth-1:0] product_term;

  // STAGE TOKENS
  // A restart drops every sample in flight, so the first sample after IDLE
  // starts from a clean phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (mode_nco_restart) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], input_nco_valid};
    end
  end

  // RATE SUM
  // A sample taken in a coast runs at the coast rate alone. The choice is made
  // here rather than in the code loop, so the first coast sample already has it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_q  <= '0;
      loop_q <= '0;
      aid_q  <= '0;
    end else if (input_nco_valid) begin
      bin_q  <= mode_nco_coast ? '0 : acq_nco_bin;
      loop_q <= mode_nco_coast ? coast_nco_rate_q : dll_nco_loop;
      aid_q  <= mode_nco_coast ? '0 : dll_nco_aid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= '0;
    end else if (stage_q[0]) begin
      partial_q <= OffsetSumWidth'(bin_q) + OffsetSumWidth'(loop_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
    end else if (stage_q[1]) begin
      offset_q <= partial_q + OffsetSumWidth'(aid_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_status_offset_q <= '0;
    end else if (stage_q[2]) begin
      if (offset_q > OffsetSumWidth'(OffsetMax)) nco_status_offset_q <= OffsetMax;
      else if (offset_q < OffsetSumWidth'(OffsetMin)) nco_status_offset_q <= OffsetMin;
      else nco_status_offset_q <= CodeOffsetWidth'(offset_q);
    end
  end

  assign nco_coast_valid = stage_q[3];

  // INCREMENT, SPLIT CARRY
  assign total_low_sum = {1'b0, hostif_nco_chip_rate[LowWidth-1:0]} + {1'b0, offset_q[LowWidth-1:0]};
  assign total_high_sum = $signed(
      {2'b00, hostif_nco_chip_rate[CodeNcoWidth-1:LowWidth]}
  ) + (HighWidth + 2)'($signed(
      offset_q[OffsetSumWidth-1:LowWidth]
  )) + $signed(
      (HighWidth + 2)'(total_carry_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_low_q   <= '0;
      total_carry_q <= 1'b0;
    end else if (stage_q[2]) begin
      total_low_q   <= total_low_sum[LowWidth-1:0];
      total_carry_q <= total_low_sum[LowWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_high_q <= '0;
    end else if (stage_q[3]) begin
      total_high_q <= total_high_sum;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_q <= '0;
    end else if (stage_q[4]) begin
      if (total_high_q[HighWidth+1]) inc_q <= '0;
      else if (total_high_q[HighWidth]) inc_q <= '1;
      else inc_q <= {total_high_q[HighWidth-1:0], total_low_q};
    end
  end

  // PHASE ACCUMULATOR, SPLIT CARRY
  assign acc_low_sum = {1'b0, acc_q[LowWidth-1:0]} + {1'b0, inc_q[LowWidth-1:0]};
  assign acc_high_sum = {1'b0, acc_q[CodeNcoWidth-1:LowWidth]} + {1'b0, inc_q[CodeNcoWidth-1:LowWidth]}
                      + (HighWidth+1)'(acc_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_low_q   <= '0;
      acc_carry_q <= 1'b0;
    end else if (stage_q[5]) begin
      acc_low_q   <= acc_low_sum[LowWidth-1:0];
      acc_carry_q <= acc_low_sum[LowWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q            <= '0;
      nco_chips_step_q <= 1'b0;
    end else if (mode_nco_restart) begin
      acc_q            <= '0;
      nco_chips_step_q <= 1'b0;
    end else if (stage_q[6]) begin
      acc_q            <= {acc_high_sum[HighWidth-1:0], acc_low_q};
      nco_chips_step_q <= acc_high_sum[HighWidth];
    end
  end

  // HALF-CHIP LENGTH
  localparam int unsigned DivSteps = HalfChipLenWidth / 2;
  localparam logic [DivisorWidth-1:0] DivStart = DivisorWidth'(1) << (30 - HalfChipLenWidth);

  logic [    DivStepWidth-1:0] div_count_q;
  logic [    DivisorWidth-1:0] div_rem_q;
  logic [HalfChipLenWidth-3:0] div_quot_q;
  logic                        length_pending_q;  // no length formed since reset
  logic [                 1:0] length_load_q;  // refresh product, then distances
  logic [    DivisorWidth-1:0] divisor;
  logic [    DivisorWidth-1:0] div_rem_in;
  logic [      DivisorWidth:0] div_shifted_first;
  logic [    DivisorWidth-1:0] div_rem_first;
  logic [      DivisorWidth:0] div_shifted_second;
  logic [    DivisorWidth-1:0] div_rem_second;
  logic                        div_take_first;
  logic                        div_take_second;
  logic                        div_enable;
  logic                        div_last;

  assign divisor = hostif_nco_chip_rate[CodeNcoWidth-1-:DivisorWidth];
  assign div_enable = mode_nco_divide | length_pending_q;
  assign div_last = div_count_q == DivStepWidth'(DivSteps - 1);

  // Two quotient bits per cycle
  assign div_rem_in = div_count_q == '0 ? DivStart : div_rem_q;
  assign div_shifted_first = {div_rem_in, 1'b0};
  assign div_take_first = div_shifted_first >= {1'b0, divisor};
  assign div_rem_first = DivisorWidth'(div_shifted_first - (div_take_first ? {1'b0, divisor} : '0));
  assign div_shifted_second = {div_rem_first, 1'b0};
  assign div_take_second = div_shifted_second >= {1'b0, divisor};
  assign div_rem_second = DivisorWidth'(div_shifted_second - (div_take_second ? {1'b0, divisor} : '0));

  // Run the divider once after reset in any state, because a reset need not
  // pass through IDLE. Two bits per cycle give S before the second sample
  // after reset needs it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_count_q      <= '0;
      div_rem_q        <= '0;
      div_quot_q       <= '0;
      half_chip_len_q  <= '0;
      length_pending_q <= 1'b1;
    end else if (div_enable) begin
      div_rem_q   <= div_rem_second;
      div_quot_q  <= {div_quot_q[HalfChipLenWidth-5:0], div_take_first, div_take_second};
      div_count_q <= div_last ? '0 : div_count_q + 1'b1;
      if (div_last) begin
        length_pending_q <= 1'b0;
        if (divisor <= DivStart) half_chip_len_q <= '1;
        else half_chip_len_q <= {div_quot_q, div_take_first, div_take_second};
      end
    end else begin
      div_count_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_load_q <= '0;
    end else begin
      length_load_q <= {length_load_q[0], length_pending_q & div_enable & div_last};
    end
  end

  // EDGE DISTANCES
  assign half_chip_len_wide = DistanceWidth'(half_chip_len_q);
  assign distance_en = stage_q[8] | (mode_nco_restart & ~length_pending_q) | length_load_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q <= '0;
    end else if (mode_nco_restart) begin
      product_q <= '0;
    end else if (stage_q[7] | length_load_q[0]) begin
      product_q <= DistanceWidth'(acc_q[CodeNcoWidth-1-:PhaseFracBits]) * half_chip_len_wide;
    end
  end

  // The restart position has a zero phase, so the product is bypassed there. A
  // product of an older phase would otherwise reach the first sample after a
  // short IDLE.
  assign product_term = mode_nco_restart ? '0 : product_q;

  // Reset to the distances of the restart position with every edge but the
  // chip start out of reach, which holds at any documented chip rate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_shape_distance_q.start_even <= '0;
      nco_shape_distance_q.end_even   <= '1;
      nco_shape_distance_q.start_odd  <= '1;
      nco_shape_distance_q.end_odd    <= '1;
    end else if (distance_en) begin
      nco_shape_distance_q.start_even <= product_term;
      nco_shape_distance_q.end_even   <= (half_chip_len_wide << (PhaseFracBits + 1)) - product_term;
      nco_shape_distance_q.start_odd  <= (half_chip_len_wide << PhaseFracBits) + product_term;
      nco_shape_distance_q.end_odd    <= (half_chip_len_wide << PhaseFracBits) - product_term;
    end
  end

  // The odd-parity reset distances are only placeholders until S exists, so
  // advance steps wait for this flag to keep h even until then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_chips_ready_q <= 1'b0;
    end else if (length_load_q[1]) begin
      nco_chips_ready_q <= 1'b1;
    end
  end

endmodule
