// Real-to-complex mixer of the ADC sample with the NCO output.
module apd_frontend_mixer
  import apd_pkg::*;
  import apd_frontend_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic signed [AdcWidth-1:0] adc_mixer_sample,
    input  lo_t                        nco_mixer_lo_q1,
    output mix_cplx_t                  mixer_cic_sample_q3
);

  logic signed [    AdcWidth-1:0] adc_q0;
  logic signed [    AdcWidth-1:0] adc_q1;
  logic signed [ProductWidth-1:0] product_re_q2;
  logic signed [ProductWidth-1:0] product_im_q2;
  // The rounded products fit the mixer width, so their top bits are copies
  // of the sign and are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProductWidth-1:0] rounded_re;
  logic signed [ProductWidth-1:0] rounded_im;
  /* verilator lint_on UNUSEDSIGNAL */

  // SAMPLE ALIGNMENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_q0 <= '0;
      adc_q1 <= '0;
    end else begin
      adc_q0 <= adc_mixer_sample;
      adc_q1 <= adc_q0;
    end
  end

  // PRODUCTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_re_q2 <= '0;
      product_im_q2 <= '0;
    end else begin
      product_re_q2 <= adc_q1 * nco_mixer_lo_q1.cosine;
      product_im_q2 <= adc_q1 * nco_mixer_lo_q1.minus_sine;
    end
  end

  // ROUNDING
  assign rounded_re = (product_re_q2 + ProductWidth'(1 << (MixShift - 1))) >>> MixShift;
  assign rounded_im = (product_im_q2 + ProductWidth'(1 << (MixShift - 1))) >>> MixShift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mixer_cic_sample_q3 <= '0;
    end else begin
      mixer_cic_sample_q3.re <= rounded_re[MixWidth-1:0];
      mixer_cic_sample_q3.im <= rounded_im[MixWidth-1:0];
    end
  end

endmodule
