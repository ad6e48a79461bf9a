// Flat-port wrapper of the acquisition engine for the smoke testbench.
module apd_tb_acq_smoke
  import apd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // REPLICA AND PROMPT
    input  logic                              replica_valid,
    input  logic signed [        BbWidth-1:0] replica_re,
    input  logic signed [        BbWidth-1:0] replica_im,
    input  logic                              replica_prompt,
    input  logic                              replica_step,
    input  logic                              replica_slewing,
    input  logic        [  HalfChipWidth-1:0] replica_phase,
    input  logic                              prompt_valid,
    input  logic signed [    PromptWidth-1:0] prompt_re,
    input  logic signed [    PromptWidth-1:0] prompt_im,
    // CONFIGURATION AND CONTROL
    input  logic        [    SegLenWidth-1:0] cfg_seg_len,
    input  logic        [  DwellLenWidth-1:0] cfg_dwell_len,
    input  logic        [                4:0] cfg_energy_shift,
    input  logic        [                3:0] cfg_input_shift,
    input  logic        [               23:0] cfg_thresh_mult,
    input  logic        [                3:0] cfg_floor_shift,
    input  logic        [                3:0] cfg_verify_a,
    input  logic        [                3:0] cfg_verify_b,
    input  logic        [                7:0] cfg_holdin_misses,
    input  logic        [CodeOffsetWidth-1:0] cfg_bin_step,
    input  logic        [   RateBinWidth-1:0] cfg_bin_count,
    input  logic        [                9:0] cfg_code_blocks,
    input  logic        [                3:0] cfg_holdin_shift,
    input  logic        [               15:0] cfg_holdin_mult,
    input  logic        [                3:0] ctrl_state,
    input  logic                              ctrl_entry,
    input  logic                              slew_busy,
    // OUTPUTS
    output logic                              slew_valid,
    output logic                              slew_advance,
    output logic        [      SlewWidth-1:0] slew_count,
    output logic signed [CodeOffsetWidth-1:0] bin_offset,
    output logic                              detect,
    output logic                              verified,
    output logic                              verify_fail,
    output logic                              search_wrap,
    output logic                              pn_lock,
    output logic        [    AcqHypWidth-1:0] status_peak_index,
    output logic        [ AcqEnergyWidth-1:0] status_peak_energy,
    output logic        [ AcqEnergyWidth-1:0] status_noise_floor,
    output logic        [ AcqEnergyWidth-1:0] status_threshold,
    output logic        [      AcqHypWidth:0] status_cross_count,
    output logic        [               15:0] status_dwell_count,
    output logic        [               15:0] status_detect_count,
    output logic        [   RateBinWidth-1:0] status_bin,
    // CELL REGISTER-FILE PORTS
    output logic        [               15:0] rf_rd_en,
    output logic        [           16*7-1:0] rf_rd_addr,
    output logic        [               15:0] rf_wr_en,
    output logic        [           16*7-1:0] rf_wr_addr,
    output logic        [          16*64-1:0] rf_wr_data
);

  replica_t    codegen_acq_replica;
  prompt_t     carrier_acq_prompt;
  acq_cfg_t    hostif_acq_cfg;
  sup_ctrl_t   supervisor_acq_ctrl;
  slew_t       acq_codegen_slew;
  acq_status_t acq_hostif_status;

  always_comb begin
    codegen_acq_replica           = '0;
    codegen_acq_replica.valid     = replica_valid;
    codegen_acq_replica.sample.re = replica_re;
    codegen_acq_replica.sample.im = replica_im;
    codegen_acq_replica.prompt    = replica_prompt;
    codegen_acq_replica.step      = replica_step;
    codegen_acq_replica.slewing   = replica_slewing;
    codegen_acq_replica.phase     = replica_phase;
    carrier_acq_prompt.valid      = prompt_valid;
    carrier_acq_prompt.value.re   = prompt_re;
    carrier_acq_prompt.value.im   = prompt_im;
    hostif_acq_cfg                = '0;
    hostif_acq_cfg.seg_len        = cfg_seg_len;
    hostif_acq_cfg.dwell_len      = cfg_dwell_len;
    hostif_acq_cfg.energy_shift   = cfg_energy_shift;
    hostif_acq_cfg.input_shift    = cfg_input_shift;
    hostif_acq_cfg.thresh_mult    = cfg_thresh_mult;
    hostif_acq_cfg.floor_shift    = cfg_floor_shift;
    hostif_acq_cfg.verify_a       = cfg_verify_a;
    hostif_acq_cfg.verify_b       = cfg_verify_b;
    hostif_acq_cfg.holdin_misses  = cfg_holdin_misses;
    hostif_acq_cfg.bin_step       = cfg_bin_step;
    hostif_acq_cfg.bin_count      = cfg_bin_count;
    hostif_acq_cfg.code_blocks    = cfg_code_blocks;
    hostif_acq_cfg.holdin_shift   = cfg_holdin_shift;
    hostif_acq_cfg.holdin_mult    = cfg_holdin_mult;
    supervisor_acq_ctrl           = '0;
    supervisor_acq_ctrl.state     = rx_state_e'(ctrl_state);
    supervisor_acq_ctrl.entry     = ctrl_entry;
  end

  apd_acq u_acq (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .codegen_acq_replica       (codegen_acq_replica),
      .carrier_acq_prompt        (carrier_acq_prompt),
      .hostif_acq_cfg            (hostif_acq_cfg),
      .supervisor_acq_ctrl       (supervisor_acq_ctrl),
      .supervisor_acq_reacq      ('0),
      .codegen_acq_slew_busy     (slew_busy),
      .codegen_chain_coast_rate  ('0),
      .acq_codegen_slew          (acq_codegen_slew),
      .acq_codegen_bin           (bin_offset),
      .acq_supervisor_detect     (detect),
      .acq_supervisor_verified   (verified),
      .acq_supervisor_verify_fail(verify_fail),
      .acq_supervisor_search_wrap(search_wrap),
      .acq_supervisor_pn_lock    (pn_lock),
      .acq_hostif_status         (acq_hostif_status)
  );

  assign slew_valid          = acq_codegen_slew.valid;
  assign slew_advance        = acq_codegen_slew.advance;
  assign slew_count          = acq_codegen_slew.count;
  assign status_peak_index   = acq_hostif_status.peak_index;
  assign status_peak_energy  = acq_hostif_status.peak_energy;
  assign status_noise_floor  = acq_hostif_status.noise_floor;
  assign status_threshold    = acq_hostif_status.threshold;
  assign status_cross_count  = acq_hostif_status.cross_count;
  assign status_dwell_count  = acq_hostif_status.dwell_count;
  assign status_detect_count = acq_hostif_status.detect_count;
  assign status_bin          = acq_hostif_status.bin;

  // Monitor taps on the cell register files, as a verifier binds them
  for (genvar g = 0; g < 16; g++) begin : g_rf
    assign rf_rd_en[g]          = u_acq.u_energy.g_lane[g].u_lane.u_cells.rd_en;
    assign rf_rd_addr[g*7+:7]   = u_acq.u_energy.g_lane[g].u_lane.u_cells.rd_addr;
    assign rf_wr_en[g]          = u_acq.u_energy.g_lane[g].u_lane.u_cells.wr_en;
    assign rf_wr_addr[g*7+:7]   = u_acq.u_energy.g_lane[g].u_lane.u_cells.wr_addr;
    assign rf_wr_data[g*64+:64] = u_acq.u_energy.g_lane[g].u_lane.u_cells.wr_data;
  end

endmodule
