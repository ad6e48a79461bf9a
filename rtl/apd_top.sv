// Spread-spectrum forward-link receiver, ADC samples in, soft symbols out.
module apd_top
  import apd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // ADC AND VGA
    input  logic signed [     AdcWidth-1:0] adc_sample,
    output logic        [     VgaWidth-1:0] vga_gain,
    // APB4 SLAVE
    input  logic        [ ApbAddrWidth-1:0] apb_paddr,
    input  logic                            apb_psel,
    input  logic                            apb_penable,
    input  logic                            apb_pwrite,
    input  logic        [ ApbDataWidth-1:0] apb_pwdata,
    input  logic        [ ApbStrbWidth-1:0] apb_pstrb,
    input  logic        [              2:0] apb_pprot,
    output logic        [ ApbDataWidth-1:0] apb_prdata,
    output logic                            apb_pready,
    output logic                            apb_pslverr,
    // AXI4-STREAM SOFT SYMBOLS
    output logic                            axis_tvalid,
    input  logic                            axis_tready,
    output logic        [AxisDataWidth-1:0] axis_tdata,
    // MISC
    output logic                            irq,
    input  logic                            tick
);

  // RESETS
  logic host_rst_n;
  logic chain_rst_n;
  logic hostif_top_soft_reset;
  logic chain_rst_req_n;

  apd_reset_sync u_host_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(host_rst_n)
  );

  // Soft reset is a flop output, so it is safe to merge into the asynchronous reset
  assign chain_rst_req_n = rst_n & ~hostif_top_soft_reset;

  apd_reset_sync u_chain_reset_sync (
      .clk       (clk),
      .rst_n     (chain_rst_req_n),
      .rst_sync_n(chain_rst_n)
  );

  // INTER-UNIT SIGNALS
  frontend_cfg_t                            hostif_frontend_cfg;
  codegen_cfg_t                             hostif_codegen_cfg;
  acq_cfg_t                                 hostif_acq_cfg;
  dll_cfg_t                                 hostif_dll_cfg;
  carrier_cfg_t                             hostif_carrier_cfg;
  symsync_cfg_t                             hostif_symsync_cfg;
  supervisor_cfg_t                          hostif_supervisor_cfg;
  host_ctrl_t                               hostif_supervisor_ctrl;

  sup_ctrl_t                                supervisor_chain_ctrl;
  events_t                                  chain_supervisor_events;

  bb_t                                      frontend_chain_bb;
  replica_t                                 codegen_chain_replica;
  prompt_t                                  carrier_chain_prompt;
  hsym_t                                    symsync_chain_hsym;
  symbol_t                                  symsync_hostif_symbol;

  logic signed        [   DopplerWidth-1:0] carrier_chain_doppler;
  logic signed        [CodeOffsetWidth-1:0] acq_codegen_bin;
  logic signed        [CodeOffsetWidth-1:0] dll_codegen_loop;
  logic signed        [CodeOffsetWidth-1:0] dll_codegen_aid;
  logic signed        [CodeOffsetWidth-1:0] codegen_chain_coast_rate;
  code_rate_t                               acq_dll_handover;
  slew_t                                    acq_codegen_slew;
  logic                                     codegen_acq_slew_busy;

  logic                                     frontend_supervisor_settled;
  logic                                     acq_supervisor_detect;
  logic                                     acq_supervisor_verified;
  logic                                     acq_supervisor_verify_fail;
  logic                                     acq_supervisor_search_wrap;
  logic                                     acq_supervisor_pn_lock;
  logic                                     acq_supervisor_pn_miss;
  logic                                     dll_supervisor_settled;
  logic                                     carrier_supervisor_prelock;
  logic                                     carrier_supervisor_lock;
  logic                                     carrier_supervisor_settled;
  logic                                     symsync_supervisor_timing_settled;
  logic                                     symsync_supervisor_no_transition;
  logic                                     symsync_supervisor_lock;
  logic                                     symsync_supervisor_resolved;

  frontend_status_t                         frontend_hostif_status;
  codegen_status_t                          codegen_hostif_status;
  acq_status_t                              acq_hostif_status;
  dll_status_t                              dll_hostif_status;
  carrier_status_t                          carrier_hostif_status;
  symsync_status_t                          symsync_hostif_status;
  supervisor_status_t                       supervisor_hostif_status;
  reacq_cfg_t                               hostif_supervisor_reacq_cfg;
  reacq_t                                   supervisor_chain_reacq;
  telemetry_t                               supervisor_hostif_telemetry;

  // EVENT BUNDLE
  always_comb begin
    chain_supervisor_events                      = '0;
    chain_supervisor_events.agc_settled          = frontend_supervisor_settled;
    chain_supervisor_events.acq_detect           = acq_supervisor_detect;
    chain_supervisor_events.acq_verified         = acq_supervisor_verified;
    chain_supervisor_events.acq_verify_fail      = acq_supervisor_verify_fail;
    chain_supervisor_events.acq_search_wrap      = acq_supervisor_search_wrap;
    chain_supervisor_events.pn_lock              = acq_supervisor_pn_lock;
    chain_supervisor_events.pn_miss              = acq_supervisor_pn_miss;
    chain_supervisor_events.code_settled         = dll_supervisor_settled;
    chain_supervisor_events.timing_settled       = symsync_supervisor_timing_settled;
    chain_supervisor_events.timing_no_transition = symsync_supervisor_no_transition;
    chain_supervisor_events.carrier_prelock      = carrier_supervisor_prelock;
    chain_supervisor_events.carrier_lock         = carrier_supervisor_lock;
    chain_supervisor_events.carrier_settled      = carrier_supervisor_settled;
    chain_supervisor_events.symbol_lock          = symsync_supervisor_lock;
    chain_supervisor_events.ambiguity_resolved   = symsync_supervisor_resolved;
  end

  // FRONT END
  apd_frontend u_frontend (
      .clk                        (clk),
      .rst_n                      (chain_rst_n),
      .adc_frontend_sample        (adc_sample),
      .frontend_vga_gain          (vga_gain),
      .hostif_frontend_cfg        (hostif_frontend_cfg),
      .supervisor_frontend_ctrl   (supervisor_chain_ctrl),
      .carrier_frontend_doppler   (carrier_chain_doppler),
      .frontend_chain_bb          (frontend_chain_bb),
      .frontend_supervisor_settled(frontend_supervisor_settled),
      .frontend_hostif_status     (frontend_hostif_status)
  );

  // CODE GENERATOR
  apd_codegen u_codegen (
      .clk                     (clk),
      .rst_n                   (chain_rst_n),
      .frontend_codegen_bb     (frontend_chain_bb),
      .hostif_codegen_cfg      (hostif_codegen_cfg),
      .supervisor_codegen_ctrl (supervisor_chain_ctrl),
      .supervisor_codegen_reacq(supervisor_chain_reacq),
      .acq_codegen_bin         (acq_codegen_bin),
      .dll_codegen_loop        (dll_codegen_loop),
      .dll_codegen_aid         (dll_codegen_aid),
      .acq_codegen_slew        (acq_codegen_slew),
      .codegen_acq_slew_busy   (codegen_acq_slew_busy),
      .codegen_chain_replica   (codegen_chain_replica),
      .codegen_chain_coast_rate(codegen_chain_coast_rate),
      .codegen_hostif_status   (codegen_hostif_status)
  );

  // ACQUISITION
  apd_acq u_acq (
      .clk                       (clk),
      .rst_n                     (chain_rst_n),
      .codegen_acq_replica       (codegen_chain_replica),
      .carrier_acq_prompt        (carrier_chain_prompt),
      .hostif_acq_cfg            (hostif_acq_cfg),
      .supervisor_acq_ctrl       (supervisor_chain_ctrl),
      .supervisor_acq_reacq      (supervisor_chain_reacq),
      .codegen_acq_slew_busy     (codegen_acq_slew_busy),
      .codegen_chain_coast_rate  (codegen_chain_coast_rate),
      .acq_codegen_slew          (acq_codegen_slew),
      .acq_codegen_bin           (acq_codegen_bin),
      .acq_supervisor_detect     (acq_supervisor_detect),
      .acq_supervisor_verified   (acq_supervisor_verified),
      .acq_supervisor_verify_fail(acq_supervisor_verify_fail),
      .acq_supervisor_search_wrap(acq_supervisor_search_wrap),
      .acq_supervisor_pn_lock    (acq_supervisor_pn_lock),
      .acq_supervisor_pn_miss    (acq_supervisor_pn_miss),
      .acq_dll_handover          (acq_dll_handover),
      .acq_hostif_status         (acq_hostif_status)
  );

  // CODE TRACKING
  apd_dll u_dll (
      .clk                   (clk),
      .rst_n                 (chain_rst_n),
      .codegen_dll_replica   (codegen_chain_replica),
      .symsync_dll_hsym      (symsync_chain_hsym),
      .hostif_dll_cfg        (hostif_dll_cfg),
      .acq_dll_handover      (acq_dll_handover),
      .supervisor_dll_ctrl   (supervisor_chain_ctrl),
      .carrier_dll_doppler   (carrier_chain_doppler),
      .dll_codegen_loop      (dll_codegen_loop),
      .dll_codegen_aid       (dll_codegen_aid),
      .dll_supervisor_settled(dll_supervisor_settled),
      .dll_hostif_status     (dll_hostif_status)
  );

  // CARRIER RECOVERY
  apd_carrier u_carrier (
      .clk                       (clk),
      .rst_n                     (chain_rst_n),
      .codegen_carrier_replica   (codegen_chain_replica),
      .symsync_carrier_hsym      (symsync_chain_hsym),
      .hostif_carrier_cfg        (hostif_carrier_cfg),
      .supervisor_carrier_ctrl   (supervisor_chain_ctrl),
      .supervisor_carrier_reacq  (supervisor_chain_reacq),
      .carrier_chain_doppler     (carrier_chain_doppler),
      .carrier_chain_prompt      (carrier_chain_prompt),
      .carrier_supervisor_prelock(carrier_supervisor_prelock),
      .carrier_supervisor_lock   (carrier_supervisor_lock),
      .carrier_supervisor_settled(carrier_supervisor_settled),
      .carrier_hostif_status     (carrier_hostif_status)
  );

  // SYMBOL SYNCHRONIZER
  apd_symsync u_symsync (
      .clk                              (clk),
      .rst_n                            (chain_rst_n),
      .carrier_symsync_prompt           (carrier_chain_prompt),
      .hostif_symsync_cfg               (hostif_symsync_cfg),
      .supervisor_symsync_ctrl          (supervisor_chain_ctrl),
      .symsync_chain_hsym               (symsync_chain_hsym),
      .symsync_hostif_symbol            (symsync_hostif_symbol),
      .symsync_supervisor_timing_settled(symsync_supervisor_timing_settled),
      .symsync_supervisor_no_transition (symsync_supervisor_no_transition),
      .symsync_supervisor_lock          (symsync_supervisor_lock),
      .symsync_supervisor_resolved      (symsync_supervisor_resolved),
      .symsync_hostif_status            (symsync_hostif_status)
  );

  // SUPERVISOR
  apd_supervisor u_supervisor (
      .clk                        (clk),
      .rst_n                      (chain_rst_n),
      .hostif_supervisor_ctrl     (hostif_supervisor_ctrl),
      .hostif_supervisor_cfg      (hostif_supervisor_cfg),
      .hostif_supervisor_reacq_cfg(hostif_supervisor_reacq_cfg),
      .chain_supervisor_events    (chain_supervisor_events),
      .symsync_supervisor_hsym    (symsync_chain_hsym),
      .carrier_supervisor_doppler (carrier_hostif_status.doppler_avg),
      .supervisor_chain_ctrl      (supervisor_chain_ctrl),
      .supervisor_chain_reacq     (supervisor_chain_reacq),
      .supervisor_hostif_status   (supervisor_hostif_status)
  );

  // TELEMETRY
  apd_supervisor_telemetry u_telemetry (
      .clk                       (clk),
      .rst_n                     (chain_rst_n),
      .carrier_telemetry_lock    (carrier_supervisor_lock),
      .carrier_telemetry_metric  (carrier_hostif_status.lock_metric),
      .carrier_telemetry_doppler (carrier_hostif_status.doppler_avg),
      .hostif_telemetry_hsym_rate(hostif_symsync_cfg.hsym_rate),
      .codegen_telemetry_replica (codegen_chain_replica),
      .telemetry_hostif_data     (supervisor_hostif_telemetry)
  );

  // HOST INTERFACE
  apd_hostif u_hostif (
      .clk                        (clk),
      .rst_n                      (host_rst_n),
      .chain_rst_n                (chain_rst_n),
      .apb_paddr                  (apb_paddr),
      .apb_psel                   (apb_psel),
      .apb_penable                (apb_penable),
      .apb_pwrite                 (apb_pwrite),
      .apb_pwdata                 (apb_pwdata),
      .apb_pstrb                  (apb_pstrb),
      .apb_pprot                  (apb_pprot),
      .apb_prdata                 (apb_prdata),
      .apb_pready                 (apb_pready),
      .apb_pslverr                (apb_pslverr),
      .axis_tvalid                (axis_tvalid),
      .axis_tready                (axis_tready),
      .axis_tdata                 (axis_tdata),
      .irq                        (irq),
      .tick                       (tick),
      .symsync_hostif_symbol      (symsync_hostif_symbol),
      .chain_hostif_events        (chain_supervisor_events),
      .frontend_hostif_status     (frontend_hostif_status),
      .codegen_hostif_status      (codegen_hostif_status),
      .acq_hostif_status          (acq_hostif_status),
      .dll_hostif_status          (dll_hostif_status),
      .carrier_hostif_status      (carrier_hostif_status),
      .symsync_hostif_status      (symsync_hostif_status),
      .supervisor_hostif_status   (supervisor_hostif_status),
      .supervisor_hostif_telemetry(supervisor_hostif_telemetry),
      .hostif_frontend_cfg        (hostif_frontend_cfg),
      .hostif_codegen_cfg         (hostif_codegen_cfg),
      .hostif_acq_cfg             (hostif_acq_cfg),
      .hostif_dll_cfg             (hostif_dll_cfg),
      .hostif_carrier_cfg         (hostif_carrier_cfg),
      .hostif_symsync_cfg         (hostif_symsync_cfg),
      .hostif_supervisor_cfg      (hostif_supervisor_cfg),
      .hostif_supervisor_reacq_cfg(hostif_supervisor_reacq_cfg),
      .hostif_supervisor_ctrl     (hostif_supervisor_ctrl),
      .hostif_top_soft_reset      (hostif_top_soft_reset)
  );

endmodule
