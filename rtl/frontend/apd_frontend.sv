// Front end from ADC samples to 20.833 MS/s complex baseband with AGC.
module apd_frontend
  import apd_pkg::*;
  import apd_frontend_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic signed      [    AdcWidth-1:0] adc_frontend_sample,
    output logic             [    VgaWidth-1:0] frontend_vga_gain,
    input  frontend_cfg_t                       hostif_frontend_cfg,
    input  sup_ctrl_t                           supervisor_frontend_ctrl,
    input  logic signed      [DopplerWidth-1:0] carrier_frontend_doppler,
    output bb_t                                 frontend_chain_bb,
    output logic                                frontend_supervisor_settled,
    output frontend_status_t                    frontend_hostif_status
);

  logic      [$clog2(SlotCycles)-1:0] slot_q;
  logic                               primed_q;
  logic                               slot_cic_primed;
  lo_t                                nco_mixer_lo_q1;
  mix_cplx_t                          mixer_cic_sample_q3;
  hb_t                                cic_hb1_sample_q;
  hb_t                                hb1_hb2_sample_q;
  hb_t                                hb2_agc_sample_q;
  logic      [     AgcLevelWidth-1:0] agc_hostif_level_q;
  logic      [         GainWidth-1:0] agc_hostif_gain_q;
  logic                               unused_ctrl;

  // SLOT COUNTER
  // The CIC output is held back until its first window holds only samples
  // taken after reset, which fixes the decimation phase of every stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q   <= '0;
      primed_q <= 1'b0;
    end else begin
      slot_q <= slot_q + 1'b1;
      if (&slot_q) primed_q <= 1'b1;
    end
  end

  assign slot_cic_primed = primed_q | (&slot_q);

  // NCO AND MIXER
  apd_frontend_nco u_nco (
      .clk                (clk),
      .rst_n              (rst_n),
      .hostif_nco_if_word (hostif_frontend_cfg.if_word),
      .carrier_nco_doppler(carrier_frontend_doppler),
      .nco_mixer_lo_q1    (nco_mixer_lo_q1)
  );

  apd_frontend_mixer u_mixer (
      .clk                (clk),
      .rst_n              (rst_n),
      .adc_mixer_sample   (adc_frontend_sample),
      .nco_mixer_lo_q1    (nco_mixer_lo_q1),
      .mixer_cic_sample_q3(mixer_cic_sample_q3)
  );

  // DECIMATION
  apd_frontend_cic u_cic (
      .clk                (clk),
      .rst_n              (rst_n),
      .slot_cic_phase     (slot_q[1:0]),
      .slot_cic_primed    (slot_cic_primed),
      .mixer_cic_sample_q3(mixer_cic_sample_q3),
      .cic_hb1_sample_q   (cic_hb1_sample_q)
  );

  apd_frontend_halfband u_hb1 (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .stage_halfband_sample_q(cic_hb1_sample_q),
      .halfband_stage_sample_q(hb1_hb2_sample_q)
  );

  apd_frontend_halfband u_hb2 (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .stage_halfband_sample_q(hb1_hb2_sample_q),
      .halfband_stage_sample_q(hb2_agc_sample_q)
  );

  // GAIN AND AGC
  apd_frontend_agc u_agc (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hb2_agc_sample_q        (hb2_agc_sample_q),
      .hostif_agc_cfg          (hostif_frontend_cfg),
      .supervisor_agc_state    (supervisor_frontend_ctrl.state),
      .agc_chain_bb_q          (frontend_chain_bb),
      .agc_vga_gain_q          (frontend_vga_gain),
      .agc_supervisor_settled_q(frontend_supervisor_settled),
      .agc_hostif_level_q      (agc_hostif_level_q),
      .agc_hostif_gain_q       (agc_hostif_gain_q)
  );

  // STATUS
  always_comb begin
    frontend_hostif_status              = '0;
    frontend_hostif_status.vga_gain     = frontend_vga_gain;
    frontend_hostif_status.level        = agc_hostif_level_q;
    frontend_hostif_status.digital_gain = agc_hostif_gain_q;
  end

  assign unused_ctrl = ^{
    supervisor_frontend_ctrl.entry,
    supervisor_frontend_ctrl.dttl_restart,
    supervisor_frontend_ctrl.fast_reacq,
    supervisor_frontend_ctrl.locks_held
  };

endmodule
