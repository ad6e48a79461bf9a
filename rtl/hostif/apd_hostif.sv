// Host interface: APB4 registers, interrupt and the soft-symbol stream.
module apd_hostif
  import apd_pkg::*;
  import apd_hostif_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   chain_rst_n,
    // APB4 SLAVE
    input  logic               [ ApbAddrWidth-1:0] apb_paddr,
    input  logic                                   apb_psel,
    input  logic                                   apb_penable,
    input  logic                                   apb_pwrite,
    input  logic               [ ApbDataWidth-1:0] apb_pwdata,
    input  logic               [ ApbStrbWidth-1:0] apb_pstrb,
    input  logic               [              2:0] apb_pprot,
    output logic               [ ApbDataWidth-1:0] apb_prdata,
    output logic                                   apb_pready,
    output logic                                   apb_pslverr,
    // AXI4-STREAM
    output logic                                   axis_tvalid,
    input  logic                                   axis_tready,
    output logic               [AxisDataWidth-1:0] axis_tdata,
    // MISC
    output logic                                   irq,
    input  logic                                   tick,
    // CHAIN
    input  symbol_t                                symsync_hostif_symbol,
    input  events_t                                chain_hostif_events,
    input  frontend_status_t                       frontend_hostif_status,
    input  codegen_status_t                        codegen_hostif_status,
    input  acq_status_t                            acq_hostif_status,
    input  dll_status_t                            dll_hostif_status,
    input  carrier_status_t                        carrier_hostif_status,
    input  symsync_status_t                        symsync_hostif_status,
    input  supervisor_status_t                     supervisor_hostif_status,
    input  telemetry_t                             supervisor_hostif_telemetry,
    output frontend_cfg_t                          hostif_frontend_cfg,
    output codegen_cfg_t                           hostif_codegen_cfg,
    output acq_cfg_t                               hostif_acq_cfg,
    output dll_cfg_t                               hostif_dll_cfg,
    output carrier_cfg_t                           hostif_carrier_cfg,
    output symsync_cfg_t                           hostif_symsync_cfg,
    output supervisor_cfg_t                        hostif_supervisor_cfg,
    output reacq_cfg_t                             hostif_supervisor_reacq_cfg,
    output host_ctrl_t                             hostif_supervisor_ctrl,
    output logic                                   hostif_top_soft_reset
);

  logic                             apb_regs_write;
  logic        [  ApbAddrWidth-1:0] apb_regs_addr;
  logic        [      RegWidth-1:0] apb_regs_merged;
  logic        [      RegWidth-1:0] apb_regs_bits;
  logic        [      RegWidth-1:0] regs_apb_rdata;
  logic                             regs_apb_mapped;
  logic                             regs_apb_read_only;

  logic        [      RegWidth-1:0] config_apb_rdata;
  logic                             config_apb_mapped;
  logic                             config_apb_read_only;
  logic        [      RegWidth-1:0] control_apb_rdata;
  logic                             control_apb_mapped;
  logic                             control_apb_read_only;

  logic                             apb_config_apply;
  cfg_set_t                         config_chain_active;
  logic                             config_irq_apply_error;
  status_set_t                      chain_hostif_status;
  logic                             tick_control_level;
  logic                             control_chain_enable;
  logic                             control_stream_flush;
  logic                             control_stream_open;
  logic                             stream_control_push;
  logic                             stream_control_overflow;
  logic        [FifoCountWidth-1:0] stream_control_level;
  logic                             stream_control_offered;

  // PPROT is ignored because all accesses have the same rights.
  logic                             unused_pprot;
  assign unused_pprot = ^apb_pprot;

  // APB FRONT END
  apd_hostif_apb u_apb (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_paddr         (apb_paddr),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .regs_apb_rdata    (regs_apb_rdata),
      .regs_apb_mapped   (regs_apb_mapped),
      .regs_apb_read_only(regs_apb_read_only),
      .apb_regs_write    (apb_regs_write),
      .apb_regs_addr     (apb_regs_addr),
      .apb_regs_merged   (apb_regs_merged),
      .apb_regs_bits     (apb_regs_bits)
  );

  // READ MUX
  assign regs_apb_mapped = control_apb_mapped | config_apb_mapped;

  always_comb begin
    if (control_apb_mapped) begin
      regs_apb_rdata     = control_apb_rdata;
      regs_apb_read_only = control_apb_read_only;
    end else begin
      regs_apb_rdata     = config_apb_rdata;
      regs_apb_read_only = config_apb_read_only;
    end
  end

  // CONFIGURATION
  assign apb_config_apply = apb_regs_write & (apb_regs_addr == RegApply) & apb_regs_bits[0];

  apd_hostif_config u_config (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_regs_write         (apb_regs_write),
      .apb_regs_addr          (apb_regs_addr),
      .apb_regs_merged        (apb_regs_merged),
      .apb_config_apply       (apb_config_apply),
      .supervisor_hostif_state(supervisor_hostif_status.state),
      .config_apb_rdata       (config_apb_rdata),
      .config_apb_mapped      (config_apb_mapped),
      .config_apb_read_only   (config_apb_read_only),
      .config_chain_active    (config_chain_active),
      .config_irq_apply_error (config_irq_apply_error)
  );

  assign hostif_frontend_cfg         = config_chain_active.frontend;
  assign hostif_codegen_cfg          = config_chain_active.codegen;
  assign hostif_acq_cfg              = config_chain_active.acq;
  assign hostif_dll_cfg              = config_chain_active.dll;
  assign hostif_carrier_cfg          = config_chain_active.carrier;
  assign hostif_symsync_cfg          = config_chain_active.symsync;
  assign hostif_supervisor_cfg       = config_chain_active.supervisor;
  assign hostif_supervisor_reacq_cfg = config_chain_active.reacq;

  // TICK
  apd_sync_2ff #(
      .Width(1)
  ) u_tick_sync (
      .clk             (clk),
      .rst_n           (rst_n),
      .async_sync_level(tick),
      .sync_level_q    (tick_control_level)
  );

  // CONTROL AND STATUS
  always_comb begin
    chain_hostif_status.frontend  = frontend_hostif_status;
    chain_hostif_status.codegen   = codegen_hostif_status;
    chain_hostif_status.acq       = acq_hostif_status;
    chain_hostif_status.dll       = dll_hostif_status;
    chain_hostif_status.carrier   = carrier_hostif_status;
    chain_hostif_status.symsync   = symsync_hostif_status;
    chain_hostif_status.telemetry = supervisor_hostif_telemetry;
  end

  apd_hostif_control u_control (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .chain_rst_n             (chain_rst_n),
      .apb_regs_write          (apb_regs_write),
      .apb_regs_addr           (apb_regs_addr),
      .apb_regs_merged         (apb_regs_merged),
      .apb_regs_bits           (apb_regs_bits),
      .control_apb_rdata       (control_apb_rdata),
      .control_apb_mapped      (control_apb_mapped),
      .control_apb_read_only   (control_apb_read_only),
      .chain_hostif_events     (chain_hostif_events),
      .supervisor_hostif_status(supervisor_hostif_status),
      .chain_hostif_status     (chain_hostif_status),
      .tick_control_level      (tick_control_level),
      .config_irq_apply_error  (config_irq_apply_error),
      .stream_control_push     (stream_control_push),
      .stream_control_overflow (stream_control_overflow),
      .stream_control_level    (stream_control_level),
      .stream_control_offered  (stream_control_offered),
      .control_chain_enable    (control_chain_enable),
      .control_top_soft_reset  (hostif_top_soft_reset),
      .control_stream_flush    (control_stream_flush),
      .control_stream_open     (control_stream_open),
      .irq                     (irq)
  );

  assign hostif_supervisor_ctrl.enable = control_chain_enable;

  // SOFT-SYMBOL STREAM
  apd_hostif_stream u_stream (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .symsync_hostif_symbol  (symsync_hostif_symbol),
      .supervisor_hostif_state(supervisor_hostif_status.state),
      .control_stream_flush   (control_stream_flush),
      .control_stream_open    (control_stream_open),
      .axis_tvalid            (axis_tvalid),
      .axis_tready            (axis_tready),
      .axis_tdata             (axis_tdata),
      .stream_control_push    (stream_control_push),
      .stream_control_overflow(stream_control_overflow),
      .stream_control_level   (stream_control_level),
      .stream_control_offered (stream_control_offered)
  );

endmodule
