// Formal harness for code-generator chip accounting at a small LFSR pair.
module apd_codegen_formal
  import apd_pkg::*;
  import apd_codegen_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  idle,
    input logic  valid,
    input logic  carry,
    input logic  ready_set,
    input slew_t slew
);

  // SMALL CODE
  // LFSR 1 is 1 + x^3 + x^4 (period 15) and LFSR 2 is 1 + x^2 + x^3 (period 7).
  // The 11-chip period truncates both, so every reload path is reached.
  localparam int unsigned Stages1 = 4;
  localparam int unsigned Stages2 = 3;
  localparam logic [LfsrStagesMax-1:0] Taps1 = 20'h0000C;
  localparam logic [LfsrStagesMax-1:0] Init1 = 20'h00001;
  localparam logic [LfsrStagesMax-1:0] Taps2 = 20'h00006;
  localparam logic [LfsrStagesMax-1:0] Init2 = 20'h00005;
  localparam int unsigned Period = 11;
  localparam logic [HalfChipWidth-1:0] HalfChips = HalfChipWidth'(2 * Period);

  codegen_cfg_t                     cfg;
  logic                             restart;
  logic                             apply;
  logic                             busy;
  logic                             stepped;
  chip_window_t                     window;
  logic         [HalfChipWidth-1:0] phase;
  logic                             ready_q;

  assign cfg = '{
          chip_rate: '0,
          lfsr1_taps: Taps1,
          lfsr1_init: Init1,
          lfsr1_len: LfsrLenWidth'(Stages1 - 1),
          lfsr2_taps: Taps2,
          lfsr2_init: Init2,
          lfsr2_len: LfsrLenWidth'(Stages2 - 1),
          gold: 1'b1,
          period: CodePeriodWidth'(Period)
      };

  assign restart = idle;
  assign apply = valid & ~idle;

  apd_codegen_chips u_chips (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mode_chips_restart  (restart),
      .input_chips_apply   (apply),
      .nco_chips_step_q    (carry),
      .nco_chips_ready_q   (ready_q),
      .hostif_chips_cfg    (cfg),
      .acq_chips_slew      (slew),
      .chips_acq_busy_q    (busy),
      .chips_output_stepped(stepped),
      .chips_shape_window  (window),
      .chips_output_phase_q(phase)
  );

  // ENVIRONMENT
  // Reset in the first cycle, later resets are free. The carry and the slew
  // request are free in every cycle, which covers every NCO rate and offset.
  // The ready flag of the NCO only rises, so it is built from a free set.
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (ready_set) begin
      ready_q <= 1'b1;
    end
  end

  // CODE TABLES
  typedef logic [LfsrStagesMax-1:0] state_table_t[Period];
  typedef logic chip_table_t[Period];

  function automatic logic [LfsrStagesMax-1:0] advance_lfsr(input logic [LfsrStagesMax-1:0] state,
                                                            input logic [LfsrStagesMax-1:0] taps,
                                                            input int unsigned stages);
    logic [LfsrStagesMax-1:0] mask;
    mask = LfsrStagesMax'((1 << stages) - 1);
    return {state[LfsrStagesMax-2:0], ^(state & taps)} & mask;
  endfunction

  function automatic state_table_t build_states(input logic [LfsrStagesMax-1:0] init,
                                                input logic [LfsrStagesMax-1:0] taps,
                                                input int unsigned stages);
    state_table_t table_out;
    logic [LfsrStagesMax-1:0] state;
    state = init;
    for (int unsigned j = 0; j < Period; j++) begin
      table_out[j] = state;
      state = advance_lfsr(state, taps, stages);
    end
    return table_out;
  endfunction

  localparam state_table_t State1 = build_states(Init1, Taps1, Stages1);
  localparam state_table_t State2 = build_states(Init2, Taps2, Stages2);

  function automatic chip_table_t build_chips();
    chip_table_t table_out;
    for (int unsigned j = 0; j < Period; j++) begin
      table_out[j] = State1[j][Stages1-1] ^ State2[j][Stages2-1];
    end
    return table_out;
  endfunction

  localparam chip_table_t Chips = build_chips();

  // REFERENCE POSITION
  // The position is counted from the restart, with the steps taken from the
  // carries and slews at the ports.
  localparam int unsigned PositionWidth = 6;

  logic                     fresh_q;  // first cycle after reset
  logic [PositionWidth-1:0] position_q;
  logic                     active_q;
  logic                     advance_q;
  logic [    SlewWidth-1:0] left_q;
  logic                     absorb;
  logic                     added;
  logic                     counted_step;

  assign absorb       = apply & active_q & ~advance_q & carry;
  assign added        = ~apply & active_q & advance_q & ready_q;
  assign counted_step = (apply & carry & ~absorb) | added;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
    end else begin
      fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= PositionWidth'(2);
    end else if (restart || fresh_q) begin
      position_q <= PositionWidth'(2);
    end else if (counted_step) begin
      position_q <= (position_q == PositionWidth'(2 * Period - 1)) ? '0 : position_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      advance_q <= 1'b0;
      left_q    <= '0;
    end else if (restart) begin
      active_q <= 1'b0;
      left_q   <= '0;
    end else if (slew.valid && !active_q) begin
      active_q  <= slew.count != '0;
      advance_q <= slew.advance;
      left_q    <= slew.count;
    end else if (absorb || added) begin
      left_q <= left_q - 1'b1;
      if (left_q == SlewWidth'(1)) active_q <= 1'b0;
    end
  end

  // EXPECTED REGISTER CONTENTS
  // Half-chip offsets are added modulo 2P before the chip index is taken.
  function automatic logic chip_at(input logic [PositionWidth-1:0] half_chip, input int offset);
    int wrapped;
    wrapped = int'(half_chip) + offset;
    if (wrapped < 0) wrapped = wrapped + 2 * Period;
    if (wrapped >= 2 * Period) wrapped = wrapped - 2 * Period;
    return Chips[wrapped/2];
  endfunction

  logic [PositionWidth-1:0] lfsr_chip;
  logic                     lfsrs_hold;
  logic                     chips_hold;
  logic                     checking;

  assign lfsr_chip = (position_q >= PositionWidth'(2 * Period - 2)) ? '0
                   : (position_q + PositionWidth'(2)) >> 1;
  assign lfsrs_hold = u_chips.lfsr1_q == State1[lfsr_chip] && u_chips.lfsr2_q == State2[lfsr_chip];
  assign chips_hold = window.prior == chip_at(
      position_q, -2
  ) && window.late == chip_at(
      position_q, -1
  ) && window.prompt == chip_at(
      position_q, 0
  ) && window.early == chip_at(
      position_q, 1
  ) && window.following == chip_at(
      position_q, 2
  );
  assign checking = rst_n && !init_q && !fresh_q;

  // PROPERTIES
  // Each one is also a concurrent assertion of apd_codegen_checker.
  assert property (@(posedge clk) !checking || phase == HalfChipWidth'(position_q));
  assert property (@(posedge clk) !checking || lfsrs_hold);
  assert property (@(posedge clk) !checking || chips_hold);
  assert property (@(posedge clk) !checking || busy == active_q);
  assert property (@(posedge clk) !checking || stepped == (apply & carry & ~absorb));

  // COVER
  cover property (@(posedge clk) checking && phase == HalfChips - 1'b1 && counted_step);
  cover property (@(posedge clk) checking && busy && advance_q && added && phase[0]);
  cover property (@(posedge clk) checking && absorb && left_q == SlewWidth'(1));

endmodule
