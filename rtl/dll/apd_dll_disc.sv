// Normalized early-minus-late discriminator by shift and restoring division.
module apd_dll_disc
  import apd_pkg::*;
  import apd_dll_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        mode_disc_off,
    input  logic                        timer_disc_start,
    input  power_pair_t                 corr_disc_power_q,
    output logic signed [DiscWidth-1:0] disc_filter_value_q,
    output logic                        disc_filter_done_q
);

  localparam int unsigned NumWidth = PowerWidth + 1;
  localparam int unsigned DivWidth = 17;
  localparam int unsigned QuotWidth = DiscWidth;
  localparam int unsigned NormSteps = NumWidth - 1;
  localparam int unsigned StepWidth = 7;
  localparam int unsigned StepSum = 1;  // sum and difference
  localparam int unsigned StepAbs = 2;  // magnitude of the difference
  localparam int unsigned StepNormLast = StepAbs + NormSteps;
  localparam int unsigned StepDivInit = StepNormLast + 1;
  localparam int unsigned StepDivFirst = StepDivInit + 1;
  localparam int unsigned StepDivLast = StepDivFirst + QuotWidth - 1;
  localparam int unsigned StepDone = StepDivLast + 1;
  localparam logic [QuotWidth-1:0] QuotMax = {1'b0, {(QuotWidth - 1) {1'b1}}};

  logic [StepWidth-1:0] step_q;
  logic [ NumWidth-1:0] total_q;
  logic [ NumWidth-1:0] diff_q;  // two's complement, then magnitude
  logic                 negative_q;
  logic [   DivWidth:0] rem_q;
  logic [QuotWidth-1:0] quot_q;

  logic                 busy;
  logic [ NumWidth-1:0] power_total;
  logic [ NumWidth-1:0] power_diff;
  logic [ DivWidth-1:0] divisor;
  logic                 fits;
  logic [QuotWidth-1:0] quot_next;
  logic [QuotWidth-1:0] quot_limited;

  assign busy = step_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (mode_disc_off) begin
      step_q <= '0;
    end else if (timer_disc_start) begin
      step_q <= StepWidth'(StepSum);
    end else if (busy) begin
      step_q <= (step_q == StepWidth'(StepDone)) ? '0 : step_q + 1'b1;
    end
  end

  // SUM AND DIFFERENCE
  assign power_total = {1'b0, corr_disc_power_q.early} + {1'b0, corr_disc_power_q.late};
  assign power_diff  = {1'b0, corr_disc_power_q.early} - {1'b0, corr_disc_power_q.late};

  // NORMALIZATION
  // Both operands shift together until the sum has its top bit set, so the
  // ratio is unchanged and 17 bits of the sum suffice for the division.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q    <= '0;
      diff_q     <= '0;
      negative_q <= 1'b0;
    end else if (timer_disc_start) begin
      total_q    <= power_total;
      diff_q     <= power_diff;
      negative_q <= power_diff[NumWidth-1];
    end else if (step_q == StepWidth'(StepAbs)) begin
      diff_q <= negative_q ? -diff_q : diff_q;
    end else if (step_q > StepWidth'(StepAbs) && step_q <= StepWidth'(StepNormLast)) begin
      if (!total_q[NumWidth-1]) begin
        total_q <= total_q << 1;
        diff_q  <= diff_q << 1;
      end
    end
  end

  // RESTORING DIVISION
  assign divisor      = total_q[NumWidth-1-:DivWidth];
  assign fits         = rem_q >= {1'b0, divisor};
  assign quot_next    = {quot_q[QuotWidth-2:0], fits};
  assign quot_limited = (quot_q > QuotMax) ? QuotMax : quot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_q  <= '0;
      quot_q <= '0;
    end else if (step_q == StepWidth'(StepDivInit)) begin
      rem_q  <= {1'b0, diff_q[NumWidth-1-:DivWidth]};
      quot_q <= '0;
    end else if (step_q >= StepWidth'(StepDivFirst) && step_q <= StepWidth'(StepDivLast)) begin
      rem_q  <= (fits ? rem_q - {1'b0, divisor} : rem_q) << 1;
      quot_q <= quot_next;
    end
  end

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disc_filter_value_q <= '0;
      disc_filter_done_q  <= 1'b0;
    end else begin
      disc_filter_done_q <= (step_q == StepWidth'(StepDone)) & ~mode_disc_off;
      if (step_q == StepWidth'(StepDone)) begin
        if (total_q == '0) disc_filter_value_q <= '0;
        else if (negative_q) disc_filter_value_q <= -$signed(quot_limited);
        else disc_filter_value_q <= $signed(quot_limited);
      end
    end
  end

endmodule
