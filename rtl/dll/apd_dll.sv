// Code tracking loop with early and late correlators and carrier aiding.
module apd_dll
  import apd_pkg::*;
  import apd_dll_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  replica_t                          codegen_dll_replica,
    input  hsym_t                             symsync_dll_hsym,
    input  dll_cfg_t                          hostif_dll_cfg,
    input  code_rate_t                        acq_dll_handover,
    input  sup_ctrl_t                         supervisor_dll_ctrl,
    input  logic signed [   DopplerWidth-1:0] carrier_dll_doppler,
    output logic signed [CodeOffsetWidth-1:0] dll_codegen_loop,
    output logic signed [CodeOffsetWidth-1:0] dll_codegen_aid,
    output logic                              dll_supervisor_settled,
    output dll_status_t                       dll_hostif_status
);

  localparam int unsigned TimerWidth = $clog2(CommitDelay + 1);

  logic                         mode_off;
  logic                         mode_verify;
  logic                         mode_track;
  logic                         mode_cut;
  logic                         hsym_end;
  logic        [CloseDelay-1:0] close_line_q;
  logic                         close;
  logic        [TimerWidth-1:0] timer_q;
  logic                         timer_busy;
  logic                         start;
  logic                         commit;
  power_pair_t                  corr_disc_power_q;
  logic signed [ DiscWidth-1:0] disc_filter_value_q;
  logic                         disc_filter_done_q;
  logic                         unused_ctrl;

  // MODE
  assign mode_off = supervisor_dll_ctrl.state < RxCodePullin;
  assign mode_verify = supervisor_dll_ctrl.state == RxPnVerify;
  assign mode_track = supervisor_dll_ctrl.state >= RxCarrierTrack;
  assign mode_cut = ~mode_off & ~mode_track;
  assign unused_ctrl = ^{supervisor_dll_ctrl.entry, supervisor_dll_ctrl.dttl_restart,
                         supervisor_dll_ctrl.fast_reacq, supervisor_dll_ctrl.locks_held,
                         symsync_dll_hsym.second};


  // UPDATE TIMING
  // Every update commits a fixed number of cycles after its strobe, so the
  // code NCO sees the new rate at a known sample.
  assign hsym_end = symsync_dll_hsym.valid & ~mode_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_line_q <= '0;
    end else if (mode_off) begin
      close_line_q <= '0;
    end else begin
      close_line_q <= {close_line_q[CloseDelay-2:0], hsym_end};
    end
  end

  assign close      = close_line_q[CloseDelay-1];
  assign timer_busy = timer_q != '0;
  assign start      = close & ~timer_busy;
  assign commit     = timer_q == TimerWidth'(CommitDelay - CloseDelay);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (mode_off) begin
      timer_q <= '0;
    end else if (start) begin
      timer_q <= TimerWidth'(1);
    end else if (timer_busy) begin
      timer_q <= commit ? '0 : timer_q + 1'b1;
    end
  end

  // CORRELATORS
  apd_dll_corr u_corr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mode_corr_off       (mode_off),
      .mode_corr_cut       (mode_cut),
      .hostif_corr_shift   (hostif_dll_cfg.corr_shift),
      .codegen_corr_replica(codegen_dll_replica),
      .symsync_corr_end    (hsym_end),
      .timer_corr_close    (close),
      .corr_disc_power_q   (corr_disc_power_q)
  );

  // DISCRIMINATOR
  apd_dll_disc u_disc (
      .clk                (clk),
      .rst_n              (rst_n),
      .mode_disc_off      (mode_off),
      .timer_disc_start   (start),
      .corr_disc_power_q  (corr_disc_power_q),
      .disc_filter_value_q(disc_filter_value_q),
      .disc_filter_done_q (disc_filter_done_q)
  );

  // LOOP FILTER
  apd_dll_filter u_filter (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .mode_filter_off            (mode_off),
      .mode_filter_verify         (mode_verify),
      .mode_filter_track          (mode_track),
      .timer_filter_close         (start),
      .timer_filter_commit        (commit),
      .hostif_filter_cfg          (hostif_dll_cfg),
      .acq_filter_handover        (acq_dll_handover),
      .carrier_filter_doppler     (carrier_dll_doppler),
      .disc_filter_value_q        (disc_filter_value_q),
      .disc_filter_done_q         (disc_filter_done_q),
      .filter_codegen_loop_q      (dll_codegen_loop),
      .filter_codegen_aid_q       (dll_codegen_aid),
      .filter_supervisor_settled_q(dll_supervisor_settled),
      .filter_hostif_status_q     (dll_hostif_status)
  );

endmodule
