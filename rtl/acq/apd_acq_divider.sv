// Unsigned restoring shift-subtract divider, one quotient bit per cycle.
module apd_acq_divider #(
    parameter int unsigned DividendWidth = 64,
    parameter int unsigned DivisorWidth  = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     handover_divider_start,
    input  logic [DividendWidth-1:0] handover_divider_dividend,
    input  logic [ DivisorWidth-1:0] handover_divider_divisor,
    output logic                     divider_handover_done,
    output logic [DividendWidth-1:0] divider_handover_quotient
);

  localparam int unsigned CountWidth = $clog2(DividendWidth + 1);

  logic                     busy_q;
  logic                     done_q;
  logic [   CountWidth-1:0] count_q;
  logic [DividendWidth-1:0] quotient_q;  // dividend bits shift out, quotient bits shift in
  logic [ DivisorWidth-1:0] divisor_q;
  logic [ DivisorWidth-1:0] remainder_q;

  // TRIAL SUBTRACTION
  logic [   DivisorWidth:0] partial;
  logic [   DivisorWidth:0] trial;
  logic                     fits;

  assign partial = {remainder_q, quotient_q[DividendWidth-1]};
  assign trial   = partial - {1'b0, divisor_q};
  assign fits    = !trial[DivisorWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      count_q     <= '0;
      quotient_q  <= '0;
      divisor_q   <= '0;
      remainder_q <= '0;
    end else if (handover_divider_start) begin
      busy_q      <= 1'b1;
      done_q      <= 1'b0;
      count_q     <= CountWidth'(DividendWidth);
      quotient_q  <= handover_divider_dividend;
      divisor_q   <= handover_divider_divisor;
      remainder_q <= '0;
    end else if (busy_q) begin
      quotient_q  <= {quotient_q[DividendWidth-2:0], fits};
      remainder_q <= fits ? trial[DivisorWidth-1:0] : partial[DivisorWidth-1:0];
      count_q     <= count_q - 1'b1;
      busy_q      <= (count_q != CountWidth'(1));
      done_q      <= (count_q == CountWidth'(1));
    end else begin
      done_q <= 1'b0;
    end
  end

  assign divider_handover_done     = done_q;
  assign divider_handover_quotient = quotient_q;

endmodule
