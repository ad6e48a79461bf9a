// Running mean of the Doppler word while every lock holds.
module apd_carrier_average
  import apd_pkg::*;
  import apd_carrier_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           carrier_average_clear,    // below PN_VERIFY
    input  logic                           carrier_average_hold,     // every lock held
    input  logic                           loop_average_load,        // Doppler word loads
    input  logic signed [DopplerWidth-1:0] carrier_chain_doppler,
    output logic signed [DopplerWidth-1:0] average_hostif_doppler_q
);

  localparam int unsigned MeanWidth = DopplerWidth + DopplerMeanFrac + 1;
  localparam int unsigned MeanCountWidth = DopplerMeanFrac + 1;
  localparam int unsigned ShiftWidth = $clog2(DopplerMeanFrac + 1);

  logic        [               1:0] step_q;
  logic signed [     MeanWidth-1:0] difference_q;
  logic signed [     MeanWidth-1:0] mean_q;
  logic        [MeanCountWidth-1:0] count_q;
  logic        [MeanCountWidth-1:0] count_next;
  logic        [    ShiftWidth-1:0] shift;

  // STEP TOKENS
  // The word is read one cycle after its load, and the lock state with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (carrier_average_clear) begin
      step_q <= '0;
    end else begin
      step_q <= {step_q[0] & carrier_average_hold, loop_average_load};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      difference_q <= '0;
    end else if (step_q[0]) begin
      difference_q <= (MeanWidth'(carrier_chain_doppler) <<< DopplerMeanFrac) - mean_q;
    end
  end

  // WEIGHT
  // The weight is 1 / 2^k after 2^k updates, so the first held update primes
  // the mean and later ones form a running mean down to the weight floor.
  assign count_next = (&count_q) ? count_q : count_q + 1'b1;

  always_comb begin
    shift = '0;
    for (int bit_index = 1; bit_index < MeanCountWidth; bit_index++) begin
      if (count_next[bit_index]) shift = ShiftWidth'(bit_index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_q  <= '0;
      count_q <= '0;
    end else if (carrier_average_clear) begin
      mean_q  <= '0;
      count_q <= '0;
    end else if (step_q[1]) begin
      mean_q  <= mean_q + (difference_q >>> shift);
      count_q <= count_next;
    end
  end

  // A mean of Doppler words stays inside the word range.
  assign average_hostif_doppler_q = mean_q[DopplerMeanFrac+:DopplerWidth];

endmodule
