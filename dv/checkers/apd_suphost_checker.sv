// Bound comparison of the layout wrapper apd_suphost with the same units in apd_top.
module apd_suphost_checker
  import apd_pkg::*;
(
    input logic                                   clk,
    input logic                                   host_rst_n,
    input logic                                   chain_rst_n,
    // APB4
    input logic               [ ApbAddrWidth-1:0] apb_paddr,
    input logic                                   apb_psel,
    input logic                                   apb_penable,
    input logic                                   apb_pwrite,
    input logic               [ ApbDataWidth-1:0] apb_pwdata,
    input logic               [ ApbStrbWidth-1:0] apb_pstrb,
    input logic               [              2:0] apb_pprot,
    input logic               [ ApbDataWidth-1:0] apb_prdata,
    input logic                                   apb_pready,
    input logic                                   apb_pslverr,
    // STREAM AND MISC
    input logic                                   axis_tvalid,
    input logic                                   axis_tready,
    input logic               [AxisDataWidth-1:0] axis_tdata,
    input logic                                   irq,
    input logic                                   tick,
    // CHAIN SIDE
    input symbol_t                                symsync_hostif_symbol,
    input hsym_t                                  symsync_chain_hsym,
    input replica_t                               codegen_chain_replica,
    input events_t                                chain_supervisor_events,
    input frontend_status_t                       frontend_hostif_status,
    input codegen_status_t                        codegen_hostif_status,
    input acq_status_t                            acq_hostif_status,
    input dll_status_t                            dll_hostif_status,
    input carrier_status_t                        carrier_hostif_status,
    input symsync_status_t                        symsync_hostif_status,
    input frontend_cfg_t                          hostif_frontend_cfg,
    input codegen_cfg_t                           hostif_codegen_cfg,
    input acq_cfg_t                               hostif_acq_cfg,
    input dll_cfg_t                               hostif_dll_cfg,
    input carrier_cfg_t                           hostif_carrier_cfg,
    input symsync_cfg_t                           hostif_symsync_cfg,
    input sup_ctrl_t                              supervisor_chain_ctrl,
    input reacq_t                                 supervisor_chain_reacq,
    input logic                                   hostif_top_soft_reset,
    // BETWEEN THE WRAPPED UNITS
    input supervisor_cfg_t                        hostif_supervisor_cfg,
    input reacq_cfg_t                             hostif_supervisor_reacq_cfg,
    input host_ctrl_t                             hostif_supervisor_ctrl,
    input supervisor_status_t                     supervisor_hostif_status,
    input telemetry_t                             supervisor_hostif_telemetry
);

  logic          [ ApbDataWidth-1:0] suphost_apb_prdata;
  logic                              suphost_apb_pready;
  logic                              suphost_apb_pslverr;
  logic                              suphost_axis_tvalid;
  logic          [AxisDataWidth-1:0] suphost_axis_tdata;
  logic                              suphost_irq;
  frontend_cfg_t                     suphost_frontend_cfg;
  codegen_cfg_t                      suphost_codegen_cfg;
  acq_cfg_t                          suphost_acq_cfg;
  dll_cfg_t                          suphost_dll_cfg;
  carrier_cfg_t                      suphost_carrier_cfg;
  symsync_cfg_t                      suphost_symsync_cfg;
  sup_ctrl_t                         suphost_chain_ctrl;
  reacq_t                            suphost_chain_reacq;
  logic                              suphost_soft_reset;
  logic                              both_out_of_reset;

  // WRAPPER ON THE SAME INPUTS
  apd_suphost u_suphost (
      .clk                    (clk),
      .host_rst_n             (host_rst_n),
      .chain_rst_n            (chain_rst_n),
      .apb_paddr              (apb_paddr),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (suphost_apb_prdata),
      .apb_pready             (suphost_apb_pready),
      .apb_pslverr            (suphost_apb_pslverr),
      .axis_tvalid            (suphost_axis_tvalid),
      .axis_tready            (axis_tready),
      .axis_tdata             (suphost_axis_tdata),
      .irq                    (suphost_irq),
      .tick                   (tick),
      .symsync_hostif_symbol  (symsync_hostif_symbol),
      .symsync_chain_hsym     (symsync_chain_hsym),
      .codegen_chain_replica  (codegen_chain_replica),
      .chain_supervisor_events(chain_supervisor_events),
      .frontend_hostif_status (frontend_hostif_status),
      .codegen_hostif_status  (codegen_hostif_status),
      .acq_hostif_status      (acq_hostif_status),
      .dll_hostif_status      (dll_hostif_status),
      .carrier_hostif_status  (carrier_hostif_status),
      .symsync_hostif_status  (symsync_hostif_status),
      .hostif_frontend_cfg    (suphost_frontend_cfg),
      .hostif_codegen_cfg     (suphost_codegen_cfg),
      .hostif_acq_cfg         (suphost_acq_cfg),
      .hostif_dll_cfg         (suphost_dll_cfg),
      .hostif_carrier_cfg     (suphost_carrier_cfg),
      .hostif_symsync_cfg     (suphost_symsync_cfg),
      .supervisor_chain_ctrl  (suphost_chain_ctrl),
      .supervisor_chain_reacq (suphost_chain_reacq),
      .hostif_top_soft_reset  (suphost_soft_reset)
  );

  assign both_out_of_reset = host_rst_n && chain_rst_n;

  // OUTPUTS
  a_prdata :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_apb_prdata == apb_prdata);
  a_pready :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_apb_pready == apb_pready);
  a_pslverr :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_apb_pslverr == apb_pslverr);
  a_tvalid :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_axis_tvalid == axis_tvalid);
  a_tdata :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_axis_tdata == axis_tdata);
  a_irq :
  assert property (@(posedge clk) disable iff (!both_out_of_reset) suphost_irq == irq);
  a_frontend_cfg :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_frontend_cfg == hostif_frontend_cfg);
  a_codegen_cfg :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_codegen_cfg == hostif_codegen_cfg);
  a_acq_cfg :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_acq_cfg == hostif_acq_cfg);
  a_dll_cfg :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_dll_cfg == hostif_dll_cfg);
  a_carrier_cfg :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_carrier_cfg == hostif_carrier_cfg);
  a_symsync_cfg :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_symsync_cfg == hostif_symsync_cfg);
  a_chain_ctrl :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_chain_ctrl == supervisor_chain_ctrl);
  a_chain_reacq :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_chain_reacq == supervisor_chain_reacq);
  a_soft_reset :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      suphost_soft_reset == hostif_top_soft_reset);

  // INSIDE THE WRAPPER
  // Telemetry reaches the ports only when its registers are read, so the nets between the wrapped
  // units are compared as well.
  a_supervisor_cfg :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      u_suphost.hostif_supervisor_cfg == hostif_supervisor_cfg);
  a_reacq_cfg :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      u_suphost.hostif_supervisor_reacq_cfg == hostif_supervisor_reacq_cfg);
  a_supervisor_ctrl :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      u_suphost.hostif_supervisor_ctrl == hostif_supervisor_ctrl);
  a_supervisor_status :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      u_suphost.supervisor_hostif_status == supervisor_hostif_status);
  a_telemetry :
  assert property (@(posedge clk) disable iff (!both_out_of_reset)
      u_suphost.supervisor_hostif_telemetry == supervisor_hostif_telemetry);

endmodule

bind apd_top apd_suphost_checker u_suphost_checker (.*);
