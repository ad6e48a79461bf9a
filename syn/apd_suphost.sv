// Layout-only block of the supervisor, telemetry and host interface, wired as in apd_top.
module apd_suphost
  import apd_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 host_rst_n,
    input  logic                                 chain_rst_n,
    // APB4 SLAVE
    input  logic             [ ApbAddrWidth-1:0] apb_paddr,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic             [ ApbDataWidth-1:0] apb_pwdata,
    input  logic             [ ApbStrbWidth-1:0] apb_pstrb,
    input  logic             [              2:0] apb_pprot,
    output logic             [ ApbDataWidth-1:0] apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr,
    // AXI4-STREAM SOFT SYMBOLS
    output logic                                 axis_tvalid,
    input  logic                                 axis_tready,
    output logic             [AxisDataWidth-1:0] axis_tdata,
    // MISC
    output logic                                 irq,
    input  logic                                 tick,
    // CHAIN SIDE
    input  symbol_t                              symsync_hostif_symbol,
    input  hsym_t                                symsync_chain_hsym,
    input  replica_t                             codegen_chain_replica,
    input  events_t                              chain_supervisor_events,
    input  frontend_status_t                     frontend_hostif_status,
    input  codegen_status_t                      codegen_hostif_status,
    input  acq_status_t                          acq_hostif_status,
    input  dll_status_t                          dll_hostif_status,
    input  carrier_status_t                      carrier_hostif_status,
    input  symsync_status_t                      symsync_hostif_status,
    output frontend_cfg_t                        hostif_frontend_cfg,
    output codegen_cfg_t                         hostif_codegen_cfg,
    output acq_cfg_t                             hostif_acq_cfg,
    output dll_cfg_t                             hostif_dll_cfg,
    output carrier_cfg_t                         hostif_carrier_cfg,
    output symsync_cfg_t                         hostif_symsync_cfg,
    output sup_ctrl_t                            supervisor_chain_ctrl,
    output reacq_t                               supervisor_chain_reacq,
    output logic                                 hostif_top_soft_reset
);

  supervisor_cfg_t    hostif_supervisor_cfg;
  reacq_cfg_t         hostif_supervisor_reacq_cfg;
  host_ctrl_t         hostif_supervisor_ctrl;
  supervisor_status_t supervisor_hostif_status;
  telemetry_t         supervisor_hostif_telemetry;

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
      .carrier_telemetry_lock    (chain_supervisor_events.carrier_lock),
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
