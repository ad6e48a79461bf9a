// Code generator and code loop joined as in the top level, for the code loop smoke test.
module apd_tb_dll_smoke
  import apd_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  bb_t                                   tb_chain_bb,
    input  codegen_cfg_t                          tb_codegen_cfg,
    input  dll_cfg_t                              tb_dll_cfg,
    input  sup_ctrl_t                             tb_chain_ctrl,
    input  logic                                  tb_chain_coast,
    input  hsym_t                                 tb_dll_hsym,
    input  logic signed     [   DopplerWidth-1:0] tb_dll_doppler,
    input  logic signed     [CodeOffsetWidth-1:0] tb_codegen_bin,
    input  code_rate_t                            tb_dll_handover,
    output replica_t                              codegen_tb_replica,
    output logic signed     [CodeOffsetWidth-1:0] dll_tb_loop,
    output logic signed     [CodeOffsetWidth-1:0] dll_tb_aid,
    output logic                                  dll_tb_settled,
    output dll_status_t                           dll_tb_status,
    output logic signed     [CodeOffsetWidth-1:0] codegen_tb_coast_rate,
    output codegen_status_t                       codegen_tb_status
);

  logic   codegen_tb_busy;
  logic   unused_busy;
  reacq_t tb_chain_reacq;

  assign unused_busy    = codegen_tb_busy;
  assign tb_chain_reacq = '{coast: tb_chain_coast, window: '0, doppler: '0};

  apd_codegen u_codegen (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .frontend_codegen_bb     (tb_chain_bb),
      .hostif_codegen_cfg      (tb_codegen_cfg),
      .supervisor_codegen_ctrl (tb_chain_ctrl),
      .supervisor_codegen_reacq(tb_chain_reacq),
      .acq_codegen_bin         (tb_codegen_bin),
      .dll_codegen_loop        (dll_tb_loop),
      .dll_codegen_aid         (dll_tb_aid),
      .acq_codegen_slew        ('0),
      .codegen_acq_slew_busy   (codegen_tb_busy),
      .codegen_chain_replica   (codegen_tb_replica),
      .codegen_chain_coast_rate(codegen_tb_coast_rate),
      .codegen_hostif_status   (codegen_tb_status)
  );

  apd_dll u_dll (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .codegen_dll_replica   (codegen_tb_replica),
      .symsync_dll_hsym      (tb_dll_hsym),
      .hostif_dll_cfg        (tb_dll_cfg),
      .acq_dll_handover      (tb_dll_handover),
      .supervisor_dll_ctrl   (tb_chain_ctrl),
      .carrier_dll_doppler   (tb_dll_doppler),
      .dll_codegen_loop      (dll_tb_loop),
      .dll_codegen_aid       (dll_tb_aid),
      .dll_supervisor_settled(dll_tb_settled),
      .dll_hostif_status     (dll_tb_status)
  );

endmodule
