// Symbol timing NCO with half-symbol strobes and window membership.
module apd_symsync_nco
  import apd_pkg::*;
  import apd_symsync_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic prompt_valid,
    input logic [HsymRateWidth-1:0] hsym_rate,
    input logic [1:0] dttl_window,
    input logic signed [PhaseWidth-1:0] loop_offset,
    input logic scan_step,  // pulse, step back half a window
    input logic mid_parity,
    output logic sample_valid,  // one cycle after prompt_valid
    output window_flags_t sample_flags,
    output logic sample_parity,  // parity of the half-symbol holding the sample
    output hsym_t hsym
);

  // WINDOW GEOMETRY
  // The geometry follows the configuration, which changes only in IDLE, so it
  // is registered to keep the window compares at one adder per cycle.
  logic [PhaseWidth+3:0] quarter_full;
  logic [PhaseWidth-1:0] quarter;
  logic [  PhaseWidth:0] mid_width;
  logic [PhaseWidth-1:0] quarter_q;
  logic [PhaseWidth-1:0] middle_q;  // half-width of the middle window
  logic [  PhaseWidth:0] outer_width_q;
  logic [PhaseWidth-1:0] a_start_q;
  logic [PhaseWidth-1:0] b1_start_q;
  logic [PhaseWidth-1:0] m_start_q;
  logic [  PhaseWidth:0] m_width_q;

  assign quarter_full = ({4'd0, hsym_rate} << 3) + ({4'd0, hsym_rate} << 2);
  assign quarter = (quarter_full > (36'd1 << 30)) ? (32'd1 << 30) : quarter_full[PhaseWidth-1:0];
  assign mid_width = (33'd1 << PhaseWidth) >> dttl_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quarter_q     <= '0;
      middle_q      <= '0;
      outer_width_q <= '0;
      a_start_q     <= '0;
      b1_start_q    <= '0;
      m_start_q     <= '0;
      m_width_q     <= '0;
    end else begin
      quarter_q     <= quarter;
      middle_q      <= quarter >> 1;
      outer_width_q <= {1'b0, quarter * 3} - {2'b00, quarter[PhaseWidth-1:1]};
      a_start_q     <= -(quarter * 3);
      b1_start_q    <= -(quarter >> 1);
      m_start_q     <= -mid_width[PhaseWidth:1];
      m_width_q     <= mid_width;
    end
  end

  // PHASE AND INCREMENT
  logic [PhaseWidth-1:0] phase_q;
  logic [PhaseWidth-1:0] increment_q;
  logic [PhaseWidth-1:0] step_q;
  logic                  step_pending_q;
  logic [PhaseWidth+1:0] sum_q;  // signed, strobe when 1 to 2 turns
  logic [PhaseWidth-1:0] increment_d;

  assign increment_d = hsym_rate - loop_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q     <= '0;
      increment_q <= '0;
      step_q      <= '0;
    end else if (prompt_valid) begin
      phase_q     <= sum_q[PhaseWidth-1:0];
      increment_q <= increment_d;
      step_q      <= step_pending_q ? (quarter_q << 1) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pending_q <= 1'b0;
    end else if (prompt_valid || scan_step) begin
      step_pending_q <= scan_step;
    end
  end

  // Increment and step change only at a sample, so the sum and flags below
  // settle two cycles after it and are stable when the next sample arrives.
  // The scan step is subtracted, which can only lengthen a half-symbol. A
  // forward step would end one up to half a half-symbol early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else begin
      sum_q <= {2'b00, phase_q} + {2'b00, increment_q} - {2'b00, step_q};
    end
  end

  // WINDOW FLAGS OF THE NEXT SAMPLE
  function automatic logic [1:0] window_test(
      input logic [PhaseWidth-1:0] position, input logic [PhaseWidth-1:0] next_position,
      input logic [PhaseWidth-1:0] start, input logic [PhaseWidth:0] width);
    logic [PhaseWidth-1:0] shifted;
    logic [PhaseWidth-1:0] shifted_next;
    logic                  member;
    logic                  leaving;
    shifted      = position - start;
    shifted_next = next_position - start;
    member       = {1'b0, shifted} < width;
    leaving      = (shifted_next < shifted) || ({1'b0, shifted_next} >= width);
    return {member, member && leaving};
  endfunction

  window_flags_t flags_d;
  window_flags_t flags_q;
  logic [PhaseWidth-1:0] next_position;

  assign next_position = sum_q[PhaseWidth-1:0];

  always_comb begin
    flags_d = '0;
    flags_d.strobe = (sum_q[PhaseWidth+1:PhaseWidth] == 2'b01);
    {flags_d.a_in, flags_d.a_last} = window_test(phase_q, next_position, a_start_q, outer_width_q);
    {flags_d.b1_in, flags_d.b1_last} =
        window_test(phase_q, next_position, b1_start_q, {1'b0, middle_q});
    {flags_d.b2_in, flags_d.b2_last} = window_test(phase_q, next_position, '0, {1'b0, middle_q});
    {flags_d.c_in, flags_d.c_last} = window_test(phase_q, next_position, middle_q, outer_width_q);
    {flags_d.m_in, flags_d.m_last} = window_test(phase_q, next_position, m_start_q, m_width_q);
    flags_d.h_last = window_test(phase_q, next_position, 32'h8000_0000, 33'h1_0000_0000) == 2'b11;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else begin
      flags_q <= flags_d;
    end
  end

  // SAMPLE OUTPUTS
  logic parity_q;
  logic sample_valid_q;
  window_flags_t sample_flags_q;
  logic sample_parity_q;
  hsym_t hsym_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
    end else if (prompt_valid && flags_q.strobe) begin
      parity_q <= ~parity_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= prompt_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_flags_q  <= '0;
      sample_parity_q <= 1'b0;
    end else if (prompt_valid) begin
      sample_flags_q  <= flags_q;
      sample_parity_q <= parity_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hsym_q <= '0;
    end else begin
      hsym_q.valid  <= prompt_valid && flags_q.strobe;
      hsym_q.second <= prompt_valid && flags_q.strobe && (parity_q != mid_parity);
    end
  end

  assign sample_valid = sample_valid_q;
  assign sample_flags = sample_flags_q;
  assign sample_parity = sample_parity_q;
  assign hsym = hsym_q;

endmodule
