// Half-symbol ambiguity resolver for Bi-phase-L.
module apd_symsync_ambiguity
  import apd_pkg::*;
  import apd_symsync_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       boundary_valid,
    input  logic                       boundary_parity,
    input  logic                       boundary_transition,
    input  logic                       lock,
    input  logic                       active,               // SYMBOL_SYNC and DATA_VALID
    input  logic                       restart,
    input  logic [               11:0] ambig_len,
    input  logic [                7:0] ambig_margin,
    output logic                       resolved,
    output logic                       mid_parity,
    output logic [AmbigCountWidth-1:0] count_even,
    output logic [AmbigCountWidth-1:0] count_odd
);

  // BLOCK COUNTERS
  logic [  AmbigCountWidth:0] boundary_count_q;
  logic [AmbigCountWidth-1:0] even_q;
  logic [AmbigCountWidth-1:0] odd_q;
  logic [AmbigCountWidth-1:0] even_next;
  logic [AmbigCountWidth-1:0] odd_next;
  logic                       block_end;

  always_comb begin
    even_next = even_q;
    odd_next  = odd_q;
    if (boundary_transition && !boundary_parity && (even_q != '1)) even_next = even_q + 1'b1;
    if (boundary_transition && boundary_parity && (odd_q != '1)) odd_next = odd_q + 1'b1;
  end

  assign block_end = boundary_valid && lock && (boundary_count_q + 1'b1 >= {ambig_len, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_count_q <= '0;
      even_q           <= '0;
      odd_q            <= '0;
    end else if (restart || !active || !lock || block_end) begin
      boundary_count_q <= '0;
      even_q           <= '0;
      odd_q            <= '0;
    end else if (boundary_valid) begin
      boundary_count_q <= boundary_count_q + 1'b1;
      even_q           <= even_next;
      odd_q            <= odd_next;
    end
  end

  // DECISION
  logic signed [AmbigCountWidth+1:0] lead;
  logic        [  AmbigCountWidth:0] lead_magnitude;
  logic                              decisive;
  logic                              winner;
  logic                              resolved_q;
  logic                              mid_parity_q;
  logic        [AmbigCountWidth-1:0] count_even_q;
  logic        [AmbigCountWidth-1:0] count_odd_q;

  assign lead = (AmbigCountWidth + 2)'(even_next) - (AmbigCountWidth + 2)'(odd_next);
  assign lead_magnitude = lead[AmbigCountWidth+1] ? (AmbigCountWidth + 1)'(-lead) :
      (AmbigCountWidth + 1)'(lead);
  assign decisive = lead_magnitude >= (AmbigCountWidth + 1)'(ambig_margin);
  assign winner = lead[AmbigCountWidth+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolved_q   <= 1'b0;
      mid_parity_q <= 1'b0;
    end else if (restart || !active) begin
      resolved_q <= 1'b0;
    end else if (block_end && decisive) begin
      if (!resolved_q) begin
        resolved_q   <= 1'b1;
        mid_parity_q <= winner;
      end else if (winner != mid_parity_q) begin
        resolved_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_even_q <= '0;
      count_odd_q  <= '0;
    end else if (block_end) begin
      count_even_q <= even_next;
      count_odd_q  <= odd_next;
    end
  end

  assign resolved   = resolved_q;
  assign mid_parity = mid_parity_q;
  assign count_even = count_even_q;
  assign count_odd  = count_odd_q;

endmodule
