// 256 complex coherent accumulators with their end-of-pass shadow registers.
module apd_acq_correlators
  import apd_pkg::*;
  import apd_acq_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  replay_t [        Groups-1:0] line_corr_replay_p4,
    input  logic    [AcqCorrelators-1:0] line_corr_code_p4,
    output coh_t    [AcqCorrelators-1:0] corr_lane_shadow,
    output drain_t  [        Groups-1:0] corr_lane_drain
);

  for (genvar group = 0; group < Groups; group++) begin : g_group
    replay_t replay;
    logic    enable;
    logic    capture;
    drain_t  drain_q;

    assign replay  = line_corr_replay_p4[group];
    assign enable  = replay.ctrl.valid && replay.ctrl.tag.active;
    assign capture = enable && replay.ctrl.last;

    // DRAIN REQUEST
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drain_q <= '0;
      end else if (capture || drain_q.valid) begin
        drain_q.valid <= capture;
        drain_q.pass  <= replay.ctrl.pass;
        drain_q.tag   <= replay.ctrl.tag;
      end
    end

    assign corr_lane_drain[group] = drain_q;

    // ACCUMULATORS
    // The sums are formed inside the enabled process, so idle correlators cost no simulation time.
    for (genvar member = 0; member < GroupSize; member++) begin : g_member
      localparam int unsigned Correlator = group * GroupSize + member;
      coh_t sum_q;
      coh_t shadow_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_q    <= '0;
          shadow_q <= '0;
        end else if (enable) begin
          sum_q.re <= accumulate(
              sum_q.re, replay.word.sample.re, line_corr_code_p4[Correlator], replay.ctrl.first
          );
          sum_q.im <= accumulate(
              sum_q.im, replay.word.sample.im, line_corr_code_p4[Correlator], replay.ctrl.first
          );
          if (replay.ctrl.last) begin
            shadow_q.re <= accumulate(
                sum_q.re, replay.word.sample.re, line_corr_code_p4[Correlator], replay.ctrl.first
            );
            shadow_q.im <= accumulate(
                sum_q.im, replay.word.sample.im, line_corr_code_p4[Correlator], replay.ctrl.first
            );
          end
        end
      end

      assign corr_lane_shadow[Correlator] = shadow_q;
    end
  end

endmodule
