// Second-order timing loop filter shared by the noncoherent loop and the DTTL.
module apd_symsync_loop
  import apd_pkg::*;
  import apd_symsync_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             held_clear,   // clears the held rate as well
    input  logic                             held_update,  // every lock held, the average follows
    input  logic                             coast,        // run at the held rate, no updates
    input  loop_error_t                      error,
    input  logic        [GainShiftWidth-1:0] kp_shift,
    input  logic        [GainShiftWidth-1:0] ki_shift,
    input  logic        [ HsymRateWidth-1:0] hsym_rate,
    output logic signed [    PhaseWidth-1:0] offset
);

  localparam int unsigned WideWidth = PhaseWidth + 2;
  localparam int unsigned FractionBits = 16;  // integrator bits below the offset LSB
  localparam int unsigned IntegratorWidth = PhaseWidth + FractionBits;
  localparam int unsigned IntegratorWideWidth = IntegratorWidth + 2;
  localparam int unsigned HeldShift = 12;  // held rate averages about 4096 updates

  logic signed [          WideWidth-1:0] limit;
  logic signed [IntegratorWideWidth-1:0] integrator_limit;
  logic signed [          WideWidth-1:0] scaled;
  logic signed [IntegratorWideWidth-1:0] integral_scaled;
  logic signed [          WideWidth-1:0] proportional_term;
  logic signed [IntegratorWideWidth-1:0] integral_term;
  logic signed [    IntegratorWidth-1:0] integrator_q;
  logic signed [          WideWidth-1:0] integrator_whole;
  logic signed [         PhaseWidth-1:0] proportional_q;
  logic signed [         PhaseWidth-1:0] offset_q;
  logic                                  update_q;

  function automatic logic signed [PhaseWidth-1:0] clamp(input logic signed [WideWidth-1:0] value,
                                                         input logic signed [WideWidth-1:0] bound);
    if (value > bound) return PhaseWidth'(bound);
    if (value < -bound) return PhaseWidth'(-bound);
    return value[PhaseWidth-1:0];
  endfunction

  function automatic logic signed [IntegratorWidth-1:0] clamp_integrator(
      input logic signed [IntegratorWideWidth-1:0] value,
      input logic signed [IntegratorWideWidth-1:0] bound);
    if (value > bound) return IntegratorWidth'(bound);
    if (value < -bound) return IntegratorWidth'(-bound);
    return value[IntegratorWidth-1:0];
  endfunction

  assign limit = WideWidth'({2'b00, hsym_rate} >> 2);
  assign integrator_limit = IntegratorWideWidth'(limit) <<< FractionBits;
  assign scaled = WideWidth'(error.value) <<< 16;
  assign integral_scaled = IntegratorWideWidth'(error.value) <<< (16 + FractionBits);

  // GAIN SHIFTS
  // The integral term keeps its fraction bits. Truncating it to the offset
  // LSB would add a steady -0.5 LSB per update at large ki_shift, which the
  // loop can only cancel with a timing offset of several samples.
  logic signed [          WideWidth-1:0] proportional_shifted_q;
  logic signed [IntegratorWideWidth-1:0] integral_shifted_q;
  logic                                  shifted_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proportional_shifted_q <= '0;
      integral_shifted_q     <= '0;
      shifted_valid_q        <= 1'b0;
    end else begin
      shifted_valid_q <= error.valid && !clear && !coast;
      if (error.valid) begin
        proportional_shifted_q <= scaled >>> kp_shift;
        integral_shifted_q     <= integral_scaled >>> ki_shift;
      end
    end
  end

  assign proportional_term = proportional_shifted_q;
  assign integral_term = IntegratorWideWidth'(integrator_q) + integral_shifted_q;
  assign integrator_whole = WideWidth'(integrator_q >>> FractionBits);

  // HELD RATE
  logic signed [    IntegratorWidth-1:0] held_q;
  logic signed [IntegratorWideWidth-1:0] held_step;
  logic signed [          WideWidth-1:0] held_whole;

  assign held_step  = (IntegratorWideWidth'(integrator_q) - IntegratorWideWidth'(held_q))
                    >>> HeldShift;
  assign held_whole = WideWidth'(held_q >>> FractionBits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (held_clear) begin
      held_q <= '0;
    end else if (shifted_valid_q && held_update) begin
      held_q <= IntegratorWidth'(IntegratorWideWidth'(held_q) + held_step);
    end
  end

  // INTEGRATOR AND PROPORTIONAL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrator_q   <= '0;
      proportional_q <= '0;
    end else if (clear) begin
      integrator_q   <= '0;
      proportional_q <= '0;
    end else if (coast) begin
      integrator_q   <= held_q;
      proportional_q <= '0;
    end else if (shifted_valid_q) begin
      integrator_q   <= clamp_integrator(integral_term, integrator_limit);
      proportional_q <= clamp(proportional_term, limit);
    end
  end

  // OFFSET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= 1'b0;
    end else begin
      update_q <= shifted_valid_q && !clear && !coast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
    end else if (clear) begin
      offset_q <= '0;
    end else if (coast) begin
      offset_q <= clamp(held_whole, limit);
    end else if (update_q) begin
      offset_q <= clamp(integrator_whole + WideWidth'(proportional_q), limit);
    end
  end

  assign offset = offset_q;

endmodule
