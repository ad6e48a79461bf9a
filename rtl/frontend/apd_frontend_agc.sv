// Digital gain, output register and noncoherent AGC with the VGA word.
module apd_frontend_agc
  import apd_pkg::*;
  import apd_frontend_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  hb_t                               hb2_agc_sample_q,
    input  frontend_cfg_t                     hostif_agc_cfg,
    input  rx_state_e                         supervisor_agc_state,
    output bb_t                               agc_chain_bb_q,
    output logic          [     VgaWidth-1:0] agc_vga_gain_q,
    output logic                              agc_supervisor_settled_q,
    output logic          [AgcLevelWidth-1:0] agc_hostif_level_q,
    output logic          [    GainWidth-1:0] agc_hostif_gain_q
);

  typedef logic signed [MultiplierWidth-1:0] operand_t;
  typedef logic signed [2*MultiplierWidth-1:0] product_t;
  typedef logic signed [AgcErrorWidth-1:0] agc_error_t;

  logic                             idle;
  logic                             unused_if_word;
  logic        [     GainWidth-1:0] gain_q;

  logic                             apply_re_q;
  logic                             apply_im_q;
  logic        [     GainWidth-1:0] gain_hold_q;
  operand_t                         operand_a;
  operand_t                         operand_b;
  product_t                         product_q;
  logic signed [       BbWidth-1:0] out_re_q;
  logic signed [       BbWidth-1:0] gain_rounded;

  logic        [   AgcMagWidth-1:0] magnitude;
  logic        [   AgcMagWidth-1:0] magnitude_re;
  logic        [   AgcMagWidth-1:0] magnitude_im;
  logic                             count_sample;
  logic        [ AgcWindowLog2-1:0] count_q;
  logic        [   AgcSumWidth-1:0] sum_q;
  logic        [   AgcSumWidth-1:0] sum_next;
  logic        [   AgcMagWidth-1:0] level_q;
  logic                             window_done_q;

  agc_error_t                       error;
  agc_error_t                       error_limit;
  agc_error_t                       error_clamped;
  agc_error_t                       tolerance;
  logic        [ AgcShiftWidth-1:0] ref_msb;
  agc_error_t                       error_q;
  logic        [ AgcShiftWidth-1:0] shift_q;
  logic                             within_q;
  logic                             update_product_q;
  logic                             update_shift_q;
  product_t                         delta_q;
  logic                             update_gain_q;
  product_t                         gain_next;
  logic                             update_vga_q;
  logic                             vga_up;
  logic                             vga_down;
  logic        [  GoodCountWidth:0] good_sum;
  logic        [GoodCountWidth-1:0] good_q;
  logic        [GoodCountWidth-1:0] good_next;

  assign idle = (supervisor_agc_state == RxIdle);

  // DIGITAL GAIN
  function automatic logic signed [BbWidth-1:0] round_saturate(input product_t value);
    product_t rounded;
    rounded = (value + product_t'(1 << (GainFracBits - 1))) >>> GainFracBits;
    if (rounded > product_t'((1 << (BbWidth - 1)) - 1)) begin
      round_saturate = BbWidth'((1 << (BbWidth - 1)) - 1);
    end else if (rounded < -product_t'(1 << (BbWidth - 1))) begin
      round_saturate = BbWidth'(1 << (BbWidth - 1));
    end else begin
      round_saturate = rounded[BbWidth-1:0];
    end
  endfunction

  assign gain_rounded = round_saturate(product_q);

  // SHARED MULTIPLIER
  // Both rails of the gain and the loop update take turns on one multiplier.
  // The update comes three cycles after a window closes, clear of the samples.
  // The gain is held for the imaginary rail so that an IDLE reset between the
  // two rails cannot split a sample.
  always_comb begin
    operand_a = operand_t'(hb2_agc_sample_q.sample.re);
    operand_b = operand_t'(gain_q);
    if (apply_re_q) begin
      operand_a = operand_t'(hb2_agc_sample_q.sample.im);
      operand_b = operand_t'(gain_hold_q);
    end else if (update_product_q) begin
      operand_a = operand_t'(error_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q <= '0;
    end else if (hb2_agc_sample_q.valid || apply_re_q || update_product_q) begin
      product_q <= operand_a * operand_b;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_re_q  <= 1'b0;
      apply_im_q  <= 1'b0;
      gain_hold_q <= GainUnity;
      out_re_q    <= '0;
    end else begin
      apply_re_q <= hb2_agc_sample_q.valid;
      apply_im_q <= apply_re_q;
      if (hb2_agc_sample_q.valid) gain_hold_q <= gain_q;
      if (apply_re_q) out_re_q <= gain_rounded;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_chain_bb_q <= '0;
    end else begin
      agc_chain_bb_q.valid <= apply_im_q;
      if (apply_im_q) begin
        agc_chain_bb_q.sample.re <= out_re_q;
        agc_chain_bb_q.sample.im <= gain_rounded;
      end
    end
  end

  // LEVEL WINDOW
  always_comb begin
    magnitude_re = AgcMagWidth'(agc_chain_bb_q.sample.re);
    magnitude_im = AgcMagWidth'(agc_chain_bb_q.sample.im);
    if (magnitude_re[AgcMagWidth-1]) magnitude_re = -magnitude_re;
    if (magnitude_im[AgcMagWidth-1]) magnitude_im = -magnitude_im;
    magnitude = magnitude_re + magnitude_im;
  end

  assign count_sample = agc_chain_bb_q.valid & ~idle;
  assign sum_next     = sum_q + AgcSumWidth'(magnitude);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      sum_q         <= '0;
      level_q       <= '0;
      window_done_q <= 1'b0;
    end else if (idle) begin
      count_q       <= '0;
      sum_q         <= '0;
      level_q       <= '0;
      window_done_q <= 1'b0;
    end else begin
      window_done_q <= 1'b0;
      if (count_sample) begin
        count_q <= count_q + 1'b1;
        if (&count_q) begin
          sum_q         <= '0;
          level_q       <= sum_next[AgcWindowLog2+:AgcMagWidth];
          window_done_q <= 1'b1;
        end else begin
          sum_q <= sum_next;
        end
      end
    end
  end

  // LEVEL ERROR
  always_comb begin
    error         = agc_error_t'(hostif_agc_cfg.agc_ref) - agc_error_t'(level_q);
    error_limit   = agc_error_t'(hostif_agc_cfg.agc_ref) >>> 1;
    tolerance     = agc_error_t'(hostif_agc_cfg.agc_ref) >>> 3;
    error_clamped = error;
    if (error > error_limit) error_clamped = error_limit;
    if (error < -error_limit) error_clamped = -error_limit;
    ref_msb = '0;
    for (int bit_index = 0; bit_index < AgcLevelWidth; bit_index++) begin
      if (hostif_agc_cfg.agc_ref[bit_index]) ref_msb = AgcShiftWidth'(bit_index);
    end
  end

  // GAIN UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q          <= '0;
      shift_q          <= '0;
      within_q         <= 1'b0;
      update_product_q <= 1'b0;
      update_shift_q   <= 1'b0;
      delta_q          <= '0;
      update_gain_q    <= 1'b0;
      update_vga_q     <= 1'b0;
    end else if (idle) begin
      error_q          <= '0;
      shift_q          <= '0;
      within_q         <= 1'b0;
      update_product_q <= 1'b0;
      update_shift_q   <= 1'b0;
      delta_q          <= '0;
      update_gain_q    <= 1'b0;
      update_vga_q     <= 1'b0;
    end else begin
      update_product_q <= window_done_q;
      update_shift_q   <= update_product_q;
      update_gain_q    <= update_shift_q;
      update_vga_q     <= update_gain_q;
      if (window_done_q) begin
        error_q  <= error_clamped;
        shift_q  <= ref_msb + AgcShiftWidth'(hostif_agc_cfg.agc_shift);
        within_q <= (error <= tolerance) && (-error <= tolerance);
      end
      if (update_shift_q) delta_q <= product_q >>> shift_q;
    end
  end

  always_comb begin
    gain_next = product_t'(gain_q) + delta_q;
    if (gain_next < product_t'(GainMin)) gain_next = product_t'(GainMin);
    if (gain_next > product_t'(GainMax)) gain_next = product_t'(GainMax);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= GainUnity;
    end else if (idle) begin
      gain_q <= GainUnity;
    end else if (update_gain_q) begin
      gain_q <= gain_next[GainWidth-1:0];
    end
  end

  // VGA WORD AND SETTLING
  assign vga_up = ~hostif_agc_cfg.vga_freeze && (gain_q >= VgaUpGain) && (agc_vga_gain_q != '1);
  assign vga_down = ~hostif_agc_cfg.vga_freeze && (gain_q <= VgaDownGain) && (agc_vga_gain_q != '0);
  assign good_sum = (GoodCountWidth + 1)'(good_q) + (GoodCountWidth + 1)'(1 << AgcWindowLog2);
  assign good_next = good_sum[GoodCountWidth] ? '1 : good_sum[GoodCountWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_vga_gain_q           <= VgaResetWord;
      good_q                   <= '0;
      agc_supervisor_settled_q <= 1'b0;
    end else if (idle) begin
      agc_vga_gain_q           <= hostif_agc_cfg.vga_init;
      good_q                   <= '0;
      agc_supervisor_settled_q <= 1'b0;
    end else if (update_vga_q) begin
      if (vga_up) agc_vga_gain_q <= agc_vga_gain_q + 1'b1;
      if (vga_down) agc_vga_gain_q <= agc_vga_gain_q - 1'b1;
      if (within_q && !vga_up && !vga_down) begin
        good_q                   <= good_next;
        agc_supervisor_settled_q <= (good_next >= hostif_agc_cfg.settle_len);
      end else begin
        good_q                   <= '0;
        agc_supervisor_settled_q <= 1'b0;
      end
    end
  end

  // STATUS
  assign unused_if_word     = ^hostif_agc_cfg.if_word;
  assign agc_hostif_level_q = AgcLevelWidth'(level_q);
  assign agc_hostif_gain_q  = gain_q;

endmodule
