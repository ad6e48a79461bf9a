// Running mean of the applied code rate, the rate of a fast-reacquisition coast.
module apd_codegen_coast
  import apd_pkg::*;
  import apd_codegen_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              mode_coast_clear,    // restart the mean
    input  logic                              mode_coast_hold,     // every lock held
    input  logic                              input_coast_valid,   // sample accepted
    input  logic                              nco_coast_valid,     // its offset is formed
    input  logic signed [CodeOffsetWidth-1:0] nco_coast_offset_q,
    output logic signed [CodeOffsetWidth-1:0] coast_chain_rate_q
);

  localparam int unsigned MeanWidth = CodeOffsetWidth + CoastFracBits + 1;
  localparam int unsigned LowWidth = MeanWidth / 2;
  localparam int unsigned HighWidth = MeanWidth - LowWidth;
  localparam int unsigned CountWidth = CoastFracBits + 1;
  localparam int unsigned ShiftWidth = $clog2(CoastFracBits + 1);

  logic                         hold_q;
  logic        [           4:0] step_q;
  logic signed [ MeanWidth-1:0] mean_q;
  logic signed [ MeanWidth-1:0] sample_q;
  logic        [  LowWidth-1:0] difference_low_q;
  logic                         difference_carry_q;
  logic signed [ MeanWidth-1:0] difference_q;
  logic signed [ MeanWidth-1:0] increment_q;
  logic        [  LowWidth-1:0] mean_low_q;
  logic                         mean_carry_q;
  logic        [CountWidth-1:0] count_q;
  logic        [ShiftWidth-1:0] shift;

  logic        [    LowWidth:0] difference_low_sum;
  logic        [ HighWidth-1:0] difference_high_sum;
  logic        [    LowWidth:0] mean_low_sum;
  logic        [ HighWidth-1:0] mean_high_sum;
  logic        [CountWidth-1:0] count_next;

  // STEP TOKENS
  // A sample enters the mean if the locks held when it was accepted. Its
  // offset is formed four cycles later, and the mean takes five more, far
  // inside the 16 cycles between samples.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (mode_coast_clear) begin
      hold_q <= 1'b0;
    end else if (input_coast_valid) begin
      hold_q <= mode_coast_hold;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (mode_coast_clear) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[3:0], nco_coast_valid & hold_q};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
    end else if (nco_coast_valid) begin
      sample_q <= MeanWidth'(nco_coast_offset_q) <<< CoastFracBits;
    end
  end

  // DIFFERENCE, SPLIT CARRY
  assign difference_low_sum = {1'b0, sample_q[LowWidth-1:0]} + {1'b0, ~mean_q[LowWidth-1:0]} + 1'b1;
  assign difference_high_sum = sample_q[MeanWidth-1:LowWidth] + ~mean_q[MeanWidth-1:LowWidth]
                             + HighWidth'(difference_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      difference_low_q   <= '0;
      difference_carry_q <= 1'b0;
    end else if (step_q[0]) begin
      difference_low_q   <= difference_low_sum[LowWidth-1:0];
      difference_carry_q <= difference_low_sum[LowWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      difference_q <= '0;
    end else if (step_q[1]) begin
      difference_q <= {difference_high_sum, difference_low_q};
    end
  end

  // WEIGHT
  // The weight is 1 / 2^k after 2^k samples, so the first sample primes the
  // mean and later ones form a running mean until the weight reaches its floor.
  assign count_next = (&count_q) ? count_q : count_q + 1'b1;

  always_comb begin
    shift = '0;
    for (int bit_index = 1; bit_index < CountWidth; bit_index++) begin
      if (count_next[bit_index]) shift = ShiftWidth'(bit_index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q <= '0;
    end else if (step_q[2]) begin
      increment_q <= difference_q >>> shift;
    end
  end

  // MEAN, SPLIT CARRY
  assign mean_low_sum  = {1'b0, mean_q[LowWidth-1:0]} + {1'b0, increment_q[LowWidth-1:0]};
  assign mean_high_sum = mean_q[MeanWidth-1:LowWidth] + increment_q[MeanWidth-1:LowWidth] + HighWidth'(mean_carry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_low_q   <= '0;
      mean_carry_q <= 1'b0;
    end else if (step_q[3]) begin
      mean_low_q   <= mean_low_sum[LowWidth-1:0];
      mean_carry_q <= mean_low_sum[LowWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_q  <= '0;
      count_q <= '0;
    end else if (mode_coast_clear) begin
      mean_q  <= '0;
      count_q <= '0;
    end else if (step_q[4]) begin
      mean_q  <= {mean_high_sum, mean_low_q};
      count_q <= count_next;
    end
  end

  // A mean of saturated offsets stays inside the offset range, so the top
  // bits need no clamp.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coast_chain_rate_q <= '0;
    end else begin
      coast_chain_rate_q <= mean_q[CoastFracBits+:CodeOffsetWidth];
    end
  end

endmodule
