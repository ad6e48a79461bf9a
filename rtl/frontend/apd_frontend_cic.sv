// Fourth-order CIC decimator by 4 on both rails.
module apd_frontend_cic
  import apd_pkg::*;
  import apd_frontend_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic      [1:0] slot_cic_phase,       // edge number modulo 4
    input  logic            slot_cic_primed,      // first real output is due
    input  mix_cplx_t       mixer_cic_sample_q3,
    output hb_t             cic_hb1_sample_q
);

  cic_cplx_t [CicOrder-1:0] integrator_q;
  cic_cplx_t [CicOrder-1:0] comb_q;
  cic_cplx_t [CicOrder-1:0] comb_delay_q;
  cic_cplx_t [CicOrder-1:0] comb_input;
  logic      [CicOrder-1:0] comb_enable;
  cic_cplx_t                rounded;

  // INTEGRATORS
  // The integrators wrap by design. Every true output fits the width, so the
  // modular result after the combs is exact.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator_q <= '0;
    end else begin
      integrator_q[0].re <= integrator_q[0].re + CicWidth'(mixer_cic_sample_q3.re);
      integrator_q[0].im <= integrator_q[0].im + CicWidth'(mixer_cic_sample_q3.im);
      for (int stage = 1; stage < CicOrder; stage++) begin
        integrator_q[stage].re <= integrator_q[stage].re + integrator_q[stage-1].re;
        integrator_q[stage].im <= integrator_q[stage].im + integrator_q[stage-1].im;
      end
    end
  end

  // COMBS
  // Each comb stage works one cycle after the one before it.
  always_comb begin
    comb_input[0] = integrator_q[CicOrder-1];
    for (int stage = 1; stage < CicOrder; stage++) begin
      comb_input[stage] = comb_q[stage-1];
    end
    for (int stage = 0; stage < CicOrder; stage++) begin
      comb_enable[stage] = (slot_cic_phase == 2'(stage + 3));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_q       <= '0;
      comb_delay_q <= '0;
    end else begin
      for (int stage = 0; stage < CicOrder; stage++) begin
        if (comb_enable[stage]) begin
          comb_q[stage].re    <= comb_input[stage].re - comb_delay_q[stage].re;
          comb_q[stage].im    <= comb_input[stage].im - comb_delay_q[stage].im;
          comb_delay_q[stage] <= comb_input[stage];
        end
      end
    end
  end

  // OUTPUT ROUNDING
  always_comb begin
    rounded.re = (comb_q[CicOrder-1].re + CicWidth'(1 << (CicShift - 1))) >>> CicShift;
    rounded.im = (comb_q[CicOrder-1].im + CicWidth'(1 << (CicShift - 1))) >>> CicShift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cic_hb1_sample_q <= '0;
    end else begin
      cic_hb1_sample_q.valid <= 1'b0;
      if (slot_cic_phase == 2'd3 && slot_cic_primed) begin
        cic_hb1_sample_q.valid     <= 1'b1;
        cic_hb1_sample_q.sample.re <= rounded.re[HbWidth-1:0];
        cic_hb1_sample_q.sample.im <= rounded.im[HbWidth-1:0];
      end
    end
  end

endmodule
