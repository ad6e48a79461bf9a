// Flat-port testbench wrapper around the front end.
module apd_tb_frontend
  import apd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic signed [     AdcWidth-1:0] adc_sample,
    output logic        [     VgaWidth-1:0] vga_gain,
    // CONFIGURATION
    input  logic        [NcoPhaseWidth-1:0] cfg_if_word,
    input  logic        [AgcLevelWidth-1:0] cfg_agc_ref,
    input  logic        [              3:0] cfg_agc_shift,
    input  logic        [     VgaWidth-1:0] cfg_vga_init,
    input  logic                            cfg_vga_freeze,
    input  logic        [             15:0] cfg_settle_len,
    // SUPERVISOR AND CARRIER
    input  logic        [              3:0] ctrl_state,
    input  logic                            ctrl_entry,
    input  logic signed [ DopplerWidth-1:0] doppler,
    // BASEBAND AND STATUS
    output logic                            bb_valid,
    output logic signed [      BbWidth-1:0] bb_re,
    output logic signed [      BbWidth-1:0] bb_im,
    output logic                            settled,
    output logic        [     VgaWidth-1:0] status_vga_gain,
    output logic        [AgcLevelWidth-1:0] status_level,
    output logic        [             15:0] status_digital_gain
);

  frontend_cfg_t    hostif_frontend_cfg;
  sup_ctrl_t        supervisor_frontend_ctrl;
  bb_t              frontend_chain_bb;
  frontend_status_t frontend_hostif_status;

  // INPUT BUNDLES
  always_comb begin
    hostif_frontend_cfg            = '0;
    hostif_frontend_cfg.if_word    = cfg_if_word;
    hostif_frontend_cfg.agc_ref    = cfg_agc_ref;
    hostif_frontend_cfg.agc_shift  = cfg_agc_shift;
    hostif_frontend_cfg.vga_init   = cfg_vga_init;
    hostif_frontend_cfg.vga_freeze = cfg_vga_freeze;
    hostif_frontend_cfg.settle_len = cfg_settle_len;

    supervisor_frontend_ctrl       = '0;
    supervisor_frontend_ctrl.state = rx_state_e'(ctrl_state);
    supervisor_frontend_ctrl.entry = ctrl_entry;
  end

  // UNIT
  apd_frontend u_frontend (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .adc_frontend_sample        (adc_sample),
      .frontend_vga_gain          (vga_gain),
      .hostif_frontend_cfg        (hostif_frontend_cfg),
      .supervisor_frontend_ctrl   (supervisor_frontend_ctrl),
      .carrier_frontend_doppler   (doppler),
      .frontend_chain_bb          (frontend_chain_bb),
      .frontend_supervisor_settled(settled),
      .frontend_hostif_status     (frontend_hostif_status)
  );

  // OUTPUT FIELDS
  assign bb_valid            = frontend_chain_bb.valid;
  assign bb_re               = frontend_chain_bb.sample.re;
  assign bb_im               = frontend_chain_bb.sample.im;
  assign status_vga_gain     = frontend_hostif_status.vga_gain;
  assign status_level        = frontend_hostif_status.level;
  assign status_digital_gain = frontend_hostif_status.digital_gain;

endmodule
