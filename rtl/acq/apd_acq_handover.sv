// Peak positions across verify, the residual code rate and the handover to the code loop.
module apd_acq_handover
  import apd_pkg::*;
  import apd_acq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // Only the state, its entry and the fast flag are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  sup_ctrl_t                         supervisor_acq_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              codegen_handover_sample,
    input  logic signed [CodeOffsetWidth-1:0] codegen_chain_coast_rate,
    input  dwell_info_t                       ctrl_handover_info,
    input  slew_t                             acq_codegen_slew,
    input  logic                              codegen_acq_slew_busy,
    input  logic                              ctrl_handover_verified,
    output logic                              handover_ctrl_busy,
    output logic signed [CodeOffsetWidth-1:0] acq_codegen_bin,
    output code_rate_t                        acq_dll_handover
);

  localparam int unsigned PositionWidth = 24;
  localparam int unsigned TimeWidth = 32;
  localparam int unsigned SpanWidth = SegLenWidth + DwellLenWidth;
  localparam int unsigned MagnitudeWidth = 16;  // position change, saturated
  localparam int unsigned DividendWidth = 64;
  localparam int unsigned RateShift = CodeNcoWidth;  // half-chips to 2^-48 half-chip per sample
  localparam logic signed [CodeOffsetWidth-1:0] RateMax = {1'b0, {(CodeOffsetWidth - 1) {1'b1}}};

  typedef enum logic [2:0] {
    StepIdle,
    StepFrame,
    StepUnwrap,
    StepStart,
    StepDivide
  } step_e;

  logic verify_entry;
  logic in_verify;
  logic slew_accept;

  assign in_verify = (supervisor_acq_ctrl.state == RxPnVerify);
  assign verify_entry = in_verify && supervisor_acq_ctrl.entry;
  assign slew_accept = acq_codegen_slew.valid && !codegen_acq_slew_busy;

  // SAMPLE TIME
  logic [TimeWidth-1:0] sample_count_q;
  logic [TimeWidth-1:0] dwell_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_count_q <= '0;
    end else if (codegen_handover_sample) begin
      sample_count_q <= sample_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_time_q <= '0;
    end else if (ctrl_handover_info.dwell_start) begin
      dwell_time_q <= sample_count_q;
    end
  end

  // DWELL SPAN
  logic [SpanWidth-1:0] span_min_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_min_q <= '0;
    end else if (ctrl_handover_info.decide) begin
      span_min_q <= SpanWidth'(ctrl_handover_info.seg_len) * SpanWidth'(ctrl_handover_info.dwell_len);
    end
  end

  // POSITION FRAME
  // Positions carry the net delay of the slews since the frame started, so a recentre does not
  // look like drift.
  step_e                           step_q;
  logic                            frame_reset;
  logic                            new_position;
  logic signed [PositionWidth-1:0] position;
  logic signed [PositionWidth-1:0] cell_position;
  logic signed [PositionWidth-1:0] net_slew_q;
  logic                            first_valid_q;
  logic signed [PositionWidth-1:0] first_position_q;
  logic        [    TimeWidth-1:0] first_time_q;
  logic signed [PositionWidth-1:0] last_position_q;
  logic        [    TimeWidth-1:0] last_time_q;

  assign frame_reset = (supervisor_acq_ctrl.state == RxIdle)
      || (verify_entry && supervisor_acq_ctrl.fast_reacq)
      || (ctrl_handover_info.decide && !ctrl_handover_info.verify);
  assign new_position = ctrl_handover_info.decide && ctrl_handover_info.position;
  assign cell_position = $signed(
      {{(PositionWidth - AcqHypWidth) {1'b0}}, ctrl_handover_info.index}
  );
  assign position = cell_position + net_slew_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      net_slew_q <= '0;
    end else if (frame_reset) begin
      net_slew_q <= '0;
    end else if (slew_accept && in_verify) begin
      net_slew_q <= acq_codegen_slew.advance
          ? net_slew_q - PositionWidth'(acq_codegen_slew.count)
          : net_slew_q + PositionWidth'(acq_codegen_slew.count);
    end
  end

  // Only verify positions enter the residual, so with A = 1 the first and last coincide and the
  // span is zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q    <= 1'b0;
      first_position_q <= '0;
      first_time_q     <= '0;
    end else if (frame_reset) begin
      first_valid_q <= 1'b0;
    end else if (new_position && ctrl_handover_info.verify && !first_valid_q) begin
      first_valid_q    <= 1'b1;
      first_position_q <= position;
      first_time_q     <= dwell_time_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_position_q <= '0;
      last_time_q     <= '0;
    end else if (new_position && first_valid_q && ctrl_handover_info.verify) begin
      last_position_q <= position;
      last_time_q     <= dwell_time_q;
    end
  end

  // POSITION CHANGE
  logic signed [ PositionWidth-1:0] change_q;
  logic        [     TimeWidth-1:0] elapsed_q;
  logic                             span_ok_q;
  logic        [MagnitudeWidth-1:0] magnitude_q;
  logic                             negative_q;
  logic signed [ PositionWidth-1:0] period;
  logic signed [ PositionWidth-1:0] half_period;
  logic signed [ PositionWidth-1:0] unwrapped;
  logic        [ PositionWidth-1:0] change_magnitude;

  assign period = $signed({{(PositionWidth - AcqHypWidth - 1) {1'b0}}, ctrl_handover_info.period});
  assign half_period = period >>> 1;

  always_comb begin
    unwrapped = change_q;
    if (ctrl_handover_info.period_short) begin
      if (change_q >= half_period) begin
        unwrapped = change_q - period;
      end else if (change_q < -half_period) begin
        unwrapped = change_q + period;
      end
    end
    change_magnitude = unwrapped[PositionWidth-1] ? PositionWidth'(-unwrapped)
        : PositionWidth'(unwrapped);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_q    <= '0;
      elapsed_q   <= '0;
      span_ok_q   <= 1'b0;
      magnitude_q <= '0;
      negative_q  <= 1'b0;
    end else begin
      if (step_q == StepFrame) begin
        change_q  <= last_position_q - first_position_q;
        elapsed_q <= last_time_q - first_time_q;
      end
      if (step_q == StepUnwrap) begin
        span_ok_q <= (elapsed_q >= TimeWidth'(span_min_q));
        negative_q <= unwrapped[PositionWidth-1];
        magnitude_q <= (change_magnitude > PositionWidth'({MagnitudeWidth{1'b1}}))
            ? '1 : change_magnitude[MagnitudeWidth-1:0];
      end
    end
  end

  // RESIDUAL DIVISION
  logic                     divider_start;
  logic                     divider_done;
  logic [DividendWidth-1:0] quotient;

  assign divider_start = (step_q == StepStart) && span_ok_q;

  apd_acq_divider #(
      .DividendWidth(DividendWidth),
      .DivisorWidth (TimeWidth)
  ) u_divider (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .handover_divider_start   (divider_start),
      .handover_divider_dividend({magnitude_q, RateShift'(0)}),
      .handover_divider_divisor (elapsed_q),
      .divider_handover_done    (divider_done),
      .divider_handover_quotient(quotient)
  );

  // SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= StepIdle;
    end else if (frame_reset) begin
      step_q <= StepIdle;
    end else begin
      unique case (step_q)
        StepIdle: begin
          if (new_position && first_valid_q && ctrl_handover_info.verify) begin
            step_q <= StepFrame;
          end
        end
        StepFrame:  step_q <= StepUnwrap;
        StepUnwrap: step_q <= StepStart;
        StepStart:  step_q <= span_ok_q ? StepDivide : StepIdle;
        StepDivide: begin
          if (divider_done) begin
            step_q <= StepIdle;
          end
        end
        default:    step_q <= StepIdle;
      endcase
    end
  end

  // RESIDUAL RATE
  // The replica runs ahead of the received code when the position grows, so the residual takes
  // the opposite sign of the change.
  logic                              residual_valid_q;
  logic signed [CodeOffsetWidth-1:0] residual_q;
  logic signed [CodeOffsetWidth-1:0] residual_magnitude;

  assign residual_magnitude = (quotient > DividendWidth'(RateMax)) ? RateMax
      : quotient[CodeOffsetWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_valid_q <= 1'b0;
      residual_q       <= '0;
    end else if (frame_reset) begin
      residual_valid_q <= 1'b0;
    end else if ((step_q == StepStart) && !span_ok_q) begin
      residual_valid_q <= 1'b0;
    end else if ((step_q == StepDivide) && divider_done) begin
      residual_valid_q <= 1'b1;
      residual_q       <= negative_q ? residual_magnitude : -residual_magnitude;
    end
  end

  // RATE IN USE
  logic                              fast_q;
  logic signed [CodeOffsetWidth-1:0] coast_rate_q;
  logic signed [CodeOffsetWidth-1:0] rate_in_use;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_q       <= 1'b0;
      coast_rate_q <= '0;
    end else if (verify_entry) begin
      fast_q       <= supervisor_acq_ctrl.fast_reacq;
      coast_rate_q <= codegen_chain_coast_rate;
    end
  end

  assign rate_in_use = fast_q ? coast_rate_q : $signed(ctrl_handover_info.bin);

  // CLOSED RATE
  logic signed [CodeOffsetWidth-1:0] closed_q;
  logic signed [CodeOffsetWidth-1:0] closed_next;
  logic signed [  CodeOffsetWidth:0] total;
  logic                              settle_q;

  always_comb begin
    total = (CodeOffsetWidth + 1)'(rate_in_use)
        + (residual_valid_q ? (CodeOffsetWidth + 1)'(residual_q) : '0);
    if (total[CodeOffsetWidth] != total[CodeOffsetWidth-1]) begin
      closed_next = total[CodeOffsetWidth] ? -RateMax - 1'b1 : RateMax;
    end else begin
      closed_next = total[CodeOffsetWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= '0;
    end else begin
      closed_q <= closed_next;
    end
  end

  // The closed rate follows the residual one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 1'b0;
    end else begin
      settle_q <= (step_q != StepIdle);
    end
  end

  assign handover_ctrl_busy = (step_q != StepIdle) || settle_q;

  // HANDOVER AND BIN
  // The code loop holds the closed rate from the cycle after the pulse, so the bin leaves the
  // total rate in that same cycle and returns on the next search.
  logic bin_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_held_q <= 1'b0;
    end else if (supervisor_acq_ctrl.state == RxPnSearch) begin
      bin_held_q <= 1'b0;
    end else if (ctrl_handover_verified) begin
      bin_held_q <= 1'b1;
    end
  end

  assign acq_codegen_bin = (bin_held_q && (supervisor_acq_ctrl.state != RxPnSearch)) ? '0 : $signed(
      ctrl_handover_info.bin
  );

  always_comb begin
    acq_dll_handover       = '0;
    acq_dll_handover.valid = ctrl_handover_verified;
    acq_dll_handover.rate  = closed_q;
  end

endmodule
