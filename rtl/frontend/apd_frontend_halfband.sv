// Decimate-by-2 halfband filter sharing one multiplier across taps and rails.
module apd_frontend_halfband
  import apd_pkg::*;
  import apd_frontend_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  hb_t  stage_halfband_sample_q,
    output hb_t  halfband_stage_sample_q
);

  localparam int unsigned OddTaps = (HbTaps + 1) / 2;
  localparam int unsigned EvenTaps = (HbTaps + 1) / 4;

  typedef logic signed [HbAccWidth-1:0] acc_t;

  hb_cplx_t    [       OddTaps-1:0] odd_line_q;  // entry 0 is the newest odd sample
  hb_cplx_t    [      EvenTaps-1:0] even_line_q;  // entry 0 is the newest even sample
  logic                             odd_q;
  logic                             output_due;
  hb_cplx_t                         centre_q;
  logic                             busy_q;
  logic        [   HbStepWidth-1:0] step_q;
  hb_cplx_t                         near_tap;
  hb_cplx_t                         far_tap;
  logic signed [   HbPairWidth-1:0] pair_sum;
  logic signed [   HbPairWidth-1:0] pair_q;
  logic                             pair_valid_q;
  logic        [   HbStepWidth-1:0] pair_step_q;
  logic signed [HbProductWidth-1:0] product_q;
  logic                             product_valid_q;
  logic        [   HbStepWidth-1:0] product_step_q;
  acc_t                             acc_re_q;
  acc_t                             acc_im_q;
  acc_t                             centre_term;
  acc_t                             acc_base;
  logic                             done_q;

  // POLYPHASE DELAY LINES
  // Only odd samples meet the outer taps and only even ones the centre tap.
  // The odd line shifts once per output, so it stays still while the pairs are
  // read out of it.
  assign output_due = stage_halfband_sample_q.valid & odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_line_q  <= '0;
      even_line_q <= '0;
      odd_q       <= 1'b0;
      centre_q    <= '0;
    end else if (stage_halfband_sample_q.valid) begin
      odd_q <= ~odd_q;
      if (odd_q) begin
        odd_line_q <= {odd_line_q[OddTaps-2:0], stage_halfband_sample_q.sample};
        centre_q   <= even_line_q[EvenTaps-1];
      end else begin
        even_line_q <= {even_line_q[EvenTaps-2:0], stage_halfband_sample_q.sample};
      end
    end
  end

  // SEQUENCER
  // Steps 0 to 3 take the real pairs and steps 4 to 7 the imaginary pairs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (output_due) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      busy_q <= (step_q != HbStepWidth'(HbSteps - 1));
      step_q <= step_q + 1'b1;
    end
  end

  // SYMMETRIC PAIRS
  // Pair p joins odd entries 3 - p and 4 + p, the taps either side of the centre.
  always_comb begin
    near_tap = odd_line_q[HbPairs-1-int'(step_q[1:0])];
    far_tap  = odd_line_q[HbPairs+int'(step_q[1:0])];
    if (step_q[HbStepWidth-1]) begin
      pair_sum = HbPairWidth'(near_tap.im) + HbPairWidth'(far_tap.im);
    end else begin
      pair_sum = HbPairWidth'(near_tap.re) + HbPairWidth'(far_tap.re);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q       <= '0;
      pair_valid_q <= 1'b0;
      pair_step_q  <= '0;
    end else begin
      pair_valid_q <= busy_q;
      if (busy_q) begin
        pair_q      <= pair_sum;
        pair_step_q <= step_q;
      end
    end
  end

  // MULTIPLIER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q       <= '0;
      product_valid_q <= 1'b0;
      product_step_q  <= '0;
    end else begin
      product_valid_q <= pair_valid_q;
      if (pair_valid_q) begin
        product_q      <= pair_q * hb_coef(pair_step_q[1:0]);
        product_step_q <= pair_step_q;
      end
    end
  end

  // ACCUMULATORS
  // The centre tap is a shift, and the rounding constant rides with it.
  always_comb begin
    if (product_step_q[HbStepWidth-1]) begin
      centre_term = (acc_t'(centre_q.im) <<< (HbFracBits - 1)) + acc_t'(1 << (HbFracBits - 1));
      acc_base    = acc_im_q;
    end else begin
      centre_term = (acc_t'(centre_q.re) <<< (HbFracBits - 1)) + acc_t'(1 << (HbFracBits - 1));
      acc_base    = acc_re_q;
    end
    if (product_step_q[1:0] == 2'd0) acc_base = centre_term;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= product_valid_q && (product_step_q == HbStepWidth'(HbSteps - 1));
      if (product_valid_q) begin
        if (product_step_q[HbStepWidth-1]) acc_im_q <= acc_base + acc_t'(product_q);
        else acc_re_q <= acc_base + acc_t'(product_q);
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halfband_stage_sample_q <= '0;
    end else begin
      halfband_stage_sample_q.valid <= done_q;
      if (done_q) begin
        halfband_stage_sample_q.sample.re <= acc_re_q[HbFracBits+:HbWidth];
        halfband_stage_sample_q.sample.im <= acc_im_q[HbFracBits+:HbWidth];
      end
    end
  end

endmodule
