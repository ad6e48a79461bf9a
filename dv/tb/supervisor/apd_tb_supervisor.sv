// Supervisor and telemetry block with their bundles opened into plain ports.
module apd_tb_supervisor
  import apd_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // SUPERVISOR INPUTS
    input  logic                     enable,
    input  logic [             14:0] events,               // events_t bit order
    input  logic                     hsym,
    input  logic [             15:0] timeout_agc,
    input  logic [             15:0] timeout_pullin,
    input  logic [             15:0] timeout_sweep,
    input  logic [             15:0] timeout_cverify,
    input  logic [             15:0] timeout_ctrack,
    input  logic [             15:0] timeout_symsync,
    input  logic [             15:0] eval_len,
    input  logic [              7:0] dropout_count,
    input  logic                     reacq_enable,
    input  logic [              7:0] reacq_window,
    input  logic [             15:0] timeout_reacq,
    input  logic [             31:0] doppler,
    // SUPERVISOR OUTPUTS
    output logic [              3:0] state,
    output logic                     entry,
    output logic                     dttl_restart,
    output logic                     fast_reacq,
    output logic                     locks_held,
    output logic                     coast,
    output logic [              7:0] window,
    output logic [             31:0] stored_doppler,
    output logic                     dropout,
    output logic                     timeout,
    output logic                     notrans,
    // TELEMETRY
    input  logic                     carrier_lock,
    input  logic [             15:0] lock_metric,
    input  logic [             31:0] hsym_rate,
    input  logic                     replica_valid,
    input  logic                     replica_slewing,
    input  logic [HalfChipWidth-1:0] replica_phase,
    output logic                     telemetry_valid,
    output logic [             15:0] telemetry_cn0,
    output logic [             15:0] telemetry_esn0,
    output logic [             31:0] telemetry_doppler,
    output logic [HalfChipWidth-1:0] telemetry_code_phase
);

  host_ctrl_t         ctrl;
  supervisor_cfg_t    cfg;
  reacq_cfg_t         reacq_cfg;
  hsym_t              strobe;
  sup_ctrl_t          chain_ctrl;
  reacq_t             reacq;
  supervisor_status_t status;
  replica_t           replica;
  telemetry_t         telemetry;

  always_comb begin
    ctrl.enable             = enable;
    cfg.timeout_agc         = timeout_agc;
    cfg.timeout_pullin      = timeout_pullin;
    cfg.timeout_sweep       = timeout_sweep;
    cfg.timeout_cverify     = timeout_cverify;
    cfg.timeout_ctrack      = timeout_ctrack;
    cfg.timeout_symsync     = timeout_symsync;
    cfg.eval_len            = eval_len;
    cfg.dropout_count       = dropout_count;
    reacq_cfg.enable        = reacq_enable;
    reacq_cfg.window        = reacq_window;
    reacq_cfg.timeout_reacq = timeout_reacq;
    strobe.valid            = hsym;
    strobe.second           = 1'b0;
    replica                 = '0;
    replica.valid           = replica_valid;
    replica.slewing         = replica_slewing;
    replica.phase           = replica_phase;
  end

  apd_supervisor u_supervisor (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .hostif_supervisor_ctrl     (ctrl),
      .hostif_supervisor_cfg      (cfg),
      .hostif_supervisor_reacq_cfg(reacq_cfg),
      .chain_supervisor_events    (events),
      .symsync_supervisor_hsym    (strobe),
      .carrier_supervisor_doppler (doppler),
      .supervisor_chain_ctrl      (chain_ctrl),
      .supervisor_chain_reacq     (reacq),
      .supervisor_hostif_status   (status)
  );

  apd_supervisor_telemetry u_telemetry (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .carrier_telemetry_lock    (carrier_lock),
      .carrier_telemetry_metric  (lock_metric),
      .carrier_telemetry_doppler (doppler),
      .hostif_telemetry_hsym_rate(hsym_rate),
      .codegen_telemetry_replica (replica),
      .telemetry_hostif_data     (telemetry)
  );

  always_comb begin
    state                = chain_ctrl.state;
    entry                = chain_ctrl.entry;
    dttl_restart         = chain_ctrl.dttl_restart;
    fast_reacq           = chain_ctrl.fast_reacq;
    locks_held           = chain_ctrl.locks_held;
    coast                = reacq.coast;
    window               = reacq.window;
    stored_doppler       = reacq.doppler;
    dropout              = status.dropout;
    timeout              = status.timeout;
    notrans              = status.notrans_flag;
    telemetry_valid      = telemetry.valid;
    telemetry_cn0        = telemetry.cn0;
    telemetry_esn0       = telemetry.esn0;
    telemetry_doppler    = telemetry.doppler;
    telemetry_code_phase = telemetry.code_phase;
  end

endmodule
