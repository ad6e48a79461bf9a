// Complex coherent accumulators, 256 at full size, with their end-of-pass shadow registers.
module apd_acq_correlators
  import apd_pkg::*;
  import apd_acq_pkg::*;
#(
    parameter  int unsigned Correlators = AcqCorrelators,
    localparam int unsigned GroupCount  = Correlators / GroupSize
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  replay_t [ GroupCount-1:0] line_corr_replay_p4,
    input  logic    [Correlators-1:0] line_corr_code_p4,
    output coh_t    [ GroupCount-1:0] corr_lane_shadow,
    output drain_t                    corr_energy_drain
);

  // DRAIN REQUEST
  // All groups replay in step, so the controls of group 0 stand for every group.
  /* verilator lint_off UNUSEDSIGNAL */
  replay_ctrl_t first_ctrl;  // the first and final-pass flags are not needed here
  /* verilator lint_on UNUSEDSIGNAL */
  logic    drain_capture;
  drain_t  drain_q;

  assign first_ctrl = line_corr_replay_p4[0].ctrl;
  assign drain_capture = first_ctrl.valid && first_ctrl.tag.active && first_ctrl.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if (drain_capture || drain_q.valid) begin
      drain_q.valid <= drain_capture;
      drain_q.pass  <= first_ctrl.pass;
      drain_q.tag   <= first_ctrl.tag;
    end
  end

  assign corr_energy_drain = drain_q;

  for (genvar group = 0; group < GroupCount; group++) begin : g_group
    replay_t                    replay;
    logic                       enable;
    logic                       capture;
    logic                       restart;
    logic        [CohWidth-1:0] preload;
    acq_sample_t                negated;
    acq_sample_t                positive;
    acq_sample_t                negative;
    coh_t        [ GroupSize:0] chain;

    assign replay = line_corr_replay_p4[group];
    assign enable = replay.ctrl.valid && replay.ctrl.tag.active;
    assign capture = enable && replay.ctrl.last;
    assign restart = enable && replay.ctrl.first;
    assign preload = -(CohWidth'(replay.ctrl.tag.seg_len) << 3);

    // The symmetric range lets the negation share the four bits.
    assign negated.re = -replay.word.sample.re;
    assign negated.im = -replay.word.sample.im;
    assign positive.re = enable ? offset_term(replay.word.sample.re) : '0;
    assign positive.im = enable ? offset_term(replay.word.sample.im) : '0;
    assign negative.re = enable ? offset_term(negated.re) : '0;
    assign negative.im = enable ? offset_term(negated.im) : '0;

    // ACCUMULATORS AND SHADOW CHAIN
    // The shadows shift one member per cycle towards member 0, which the lane reads, and fill
    // with zeros behind the last member. This replaces a 16-way select per lane and an enable
    // per shadow bit.
    assign chain[GroupSize] = '0;

    for (genvar member = 0; member < GroupSize; member++) begin : g_member
      localparam int unsigned Correlator = group * GroupSize + member;
      logic negate;
      coh_t sum_q;
      coh_t shadow_q;

      assign negate = line_corr_code_p4[Correlator];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_q <= '0;
        end else if (enable) begin
          sum_q.re <= accumulate_offset(
              sum_q.re, negate ? negative.re : positive.re, restart, preload
          );
          sum_q.im <= accumulate_offset(
              sum_q.im, negate ? negative.im : positive.im, restart, preload
          );
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_q <= '0;
        end else if (capture) begin
          shadow_q.re <= accumulate_offset(
              sum_q.re, negate ? negative.re : positive.re, restart, preload
          );
          shadow_q.im <= accumulate_offset(
              sum_q.im, negate ? negative.im : positive.im, restart, preload
          );
        end else begin
          shadow_q <= chain[member+1];
        end
      end

      assign chain[member] = shadow_q;
    end

    assign corr_lane_shadow[group] = chain[0];
  end

endmodule
