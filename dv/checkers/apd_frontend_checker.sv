// Bound assertions of the front end.

// Assertions sample the reset synchronously through disable iff, while the
// design uses it asynchronously. That is intended.
/* verilator lint_off SYNCASYNCNET */
module apd_frontend_checker
  import apd_pkg::*;
  import apd_frontend_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic             [NcoPhaseWidth-1:0] if_word,
    input logic             [     VgaWidth-1:0] vga_init,
    input logic                                 vga_freeze,
    input logic                                 state_idle,
    input logic signed      [ DopplerWidth-1:0] carrier_frontend_doppler,
    input logic             [     VgaWidth-1:0] frontend_vga_gain,
    input bb_t                                  frontend_chain_bb,
    input logic                                 frontend_supervisor_settled,
    input frontend_status_t                     frontend_hostif_status,
    input logic             [NcoPhaseWidth-1:0] nco_phase,
    input logic             [NcoPhaseWidth-1:0] nco_increment,
    input mix_cplx_t                            mixer_sample,
    input hb_t                                  cic_sample,
    input hb_t                                  hb1_sample,
    input hb_t                                  hb2_sample,
    input logic             [    GainWidth-1:0] agc_gain,
    input logic                                 agc_vga_update
);

  localparam int unsigned MixBound = 8188;
  localparam int unsigned CicBound = 16376;
  localparam int unsigned Hb1Bound = 21350;
  localparam int unsigned Hb2Bound = 27835;
  localparam int unsigned LevelBound = 4096;
  localparam int unsigned FirstValidEdge = 54;

  logic       past_valid_q;
  logic [5:0] edge_q;
  logic       seen_valid_q;
  logic [4:0] since_valid_q;

  // HELPER STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q  <= 1'b0;
      edge_q        <= '0;
      seen_valid_q  <= 1'b0;
      since_valid_q <= '0;
    end else begin
      past_valid_q <= 1'b1;
      if (edge_q != '1) edge_q <= edge_q + 1'b1;
      if (frontend_chain_bb.valid) begin
        seen_valid_q  <= 1'b1;
        since_valid_q <= '0;
      end else if (since_valid_q != '1) begin
        since_valid_q <= since_valid_q + 1'b1;
      end
    end
  end

  function automatic logic in_bound(input logic signed [31:0] value, input int unsigned bound);
    in_bound = (value <= $signed(bound)) && (value >= -$signed(bound));
  endfunction

  // VALID CADENCE
  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    !seen_valid_q && frontend_chain_bb.valid |-> edge_q == 6'(FirstValidEdge + 1));

  a_first_valid_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    edge_q > 6'(FirstValidEdge + 1) |-> seen_valid_q);

  a_valid_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    seen_valid_q && frontend_chain_bb.valid |-> since_valid_q == 5'(SlotCycles - 1));

  a_valid_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    seen_valid_q |-> since_valid_q < 5'(SlotCycles));

  // KNOWN OUTPUTS
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {frontend_chain_bb, frontend_vga_gain, frontend_supervisor_settled, frontend_hostif_status}
  ));

  // NCO CONTINUITY
  a_nco_increment :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> nco_increment == $past(
      if_word + NcoPhaseWidth'(carrier_frontend_doppler)
  ));

  a_nco_phase :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> nco_phase == $past(
      nco_phase
  ) + $past(
      nco_increment
  ));

  // The accumulated phase is kept from reset with no reference to the design,
  // so a load or a skipped add at a frequency write or a sweep reversal shows
  // up in every later cycle, not only in the cycle of the change.
  logic [NcoPhaseWidth-1:0] model_phase_q;
  logic [NcoPhaseWidth-1:0] model_increment_q;
  logic                     frequency_change_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_phase_q      <= '0;
      model_increment_q  <= '0;
      frequency_change_q <= 1'b0;
    end else begin
      model_phase_q <= model_phase_q + model_increment_q;
      model_increment_q <= if_word + NcoPhaseWidth'(carrier_frontend_doppler);
      frequency_change_q <= (if_word + NcoPhaseWidth'(carrier_frontend_doppler)) != model_increment_q;
    end
  end

  a_nco_phase_from_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    nco_phase == model_phase_q && nco_increment == model_increment_q);

  a_nco_continuous_at_change :
  assert property (@(posedge clk) disable iff (!rst_n) frequency_change_q |-> nco_phase == $past(
      nco_phase
  ) + $past(
      nco_increment
  ));

  // NUMERIC BOUNDS
  a_mixer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_bound(
      32'(mixer_sample.re), MixBound
  ) && in_bound(
      32'(mixer_sample.im), MixBound
  ));

  a_cic_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cic_sample.valid |-> in_bound(
      32'(cic_sample.sample.re), CicBound
  ) && in_bound(
      32'(cic_sample.sample.im), CicBound
  ));

  a_hb1_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hb1_sample.valid |-> in_bound(
      32'(hb1_sample.sample.re), Hb1Bound
  ) && in_bound(
      32'(hb1_sample.sample.im), Hb1Bound
  ));

  a_hb2_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hb2_sample.valid |-> in_bound(
      32'(hb2_sample.sample.re), Hb2Bound
  ) && in_bound(
      32'(hb2_sample.sample.im), Hb2Bound
  ));

  a_gain_bound :
  assert property (@(posedge clk) disable iff (!rst_n) agc_gain >= GainMin);

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    frontend_hostif_status.level <= AgcLevelWidth'(LevelBound));

  // VGA WORD
  a_vga_idle :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      state_idle
  ) |-> frontend_vga_gain == $past(
      vga_init
  ));

  a_vga_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      !state_idle
  ) && frontend_vga_gain != $past(
      frontend_vga_gain
  ) |-> $past(
      agc_vga_update
  ) && !$past(
      vga_freeze
  ) && (frontend_vga_gain == $past(
      frontend_vga_gain
  ) + 1'b1 || frontend_vga_gain == $past(
      frontend_vga_gain
  ) - 1'b1));

  a_vga_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      !state_idle
  ) |-> !($past(
      frontend_vga_gain
  ) == '1 && frontend_vga_gain == '0) && !($past(
      frontend_vga_gain
  ) == '0 && frontend_vga_gain == '1));

  a_settled_idle :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && $past(
      state_idle
  ) |-> !frontend_supervisor_settled);

  // COVER
  c_settled :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(frontend_supervisor_settled));

  c_vga_at_top :
  cover property (@(posedge clk) disable iff (!rst_n) frontend_vga_gain == '1);

  c_vga_at_bottom :
  cover property (@(posedge clk) disable iff (!rst_n) frontend_vga_gain == '0);

  c_vga_frozen :
  cover property (@(posedge clk) disable iff (!rst_n) vga_freeze && !state_idle);

  c_doppler_input :
  cover property (@(posedge clk) disable iff (!rst_n) carrier_frontend_doppler != '0);

endmodule

bind apd_frontend apd_frontend_checker u_apd_frontend_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .if_word                    (hostif_frontend_cfg.if_word),
    .vga_init                   (hostif_frontend_cfg.vga_init),
    .vga_freeze                 (hostif_frontend_cfg.vga_freeze),
    .state_idle                 (supervisor_frontend_ctrl.state == RxIdle),
    .carrier_frontend_doppler   (carrier_frontend_doppler),
    .frontend_vga_gain          (frontend_vga_gain),
    .frontend_chain_bb          (frontend_chain_bb),
    .frontend_supervisor_settled(frontend_supervisor_settled),
    .frontend_hostif_status     (frontend_hostif_status),
    .nco_phase                  (u_nco.phase_q0),
    .nco_increment              (u_nco.increment_q0),
    .mixer_sample               (mixer_cic_sample_q3),
    .cic_sample                 (cic_hb1_sample_q),
    .hb1_sample                 (hb1_hb2_sample_q),
    .hb2_sample                 (hb2_agc_sample_q),
    .agc_gain                   (u_agc.gain_q),
    .agc_vga_update             (u_agc.update_vga_q)
);
