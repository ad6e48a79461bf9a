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

  // QUARTER COUNTERS
  // A block is decided every quarter block over its last four quarters, so a
  // parity change is seen within 1.25 blocks instead of two.
  localparam int unsigned Quarters = 4;
  localparam int unsigned QuarterWidth = AmbigCountWidth - 1;

  logic [AmbigCountWidth-1:0] boundary_count_q;
  logic [   QuarterWidth-1:0] even_q;
  logic [   QuarterWidth-1:0] odd_q;
  logic [   QuarterWidth-1:0] even_next;
  logic [   QuarterWidth-1:0] odd_next;
  logic [   QuarterWidth-1:0] even_part_q      [Quarters];
  logic [   QuarterWidth-1:0] odd_part_q       [Quarters];
  logic [AmbigCountWidth-1:0] even_total_q;
  logic [AmbigCountWidth-1:0] odd_total_q;
  logic [AmbigCountWidth-1:0] even_window;
  logic [AmbigCountWidth-1:0] odd_window;
  logic [                2:0] filled_q;
  logic                       quarter_end;
  logic                       block_end;
  logic                       history_clear;

  always_comb begin
    even_next = even_q;
    odd_next  = odd_q;
    if (boundary_transition && !boundary_parity && (even_q != '1)) even_next = even_q + 1'b1;
    if (boundary_transition && boundary_parity && (odd_q != '1)) odd_next = odd_q + 1'b1;
  end

  // A quarter is ambig_len / 2 boundaries, so an odd ambig_len is rounded down.
  logic unused_len_bit;
  assign unused_len_bit = ambig_len[0];

  assign quarter_end = boundary_valid && lock &&
      (boundary_count_q + 1'b1 >= {1'b0, ambig_len[AmbigCountWidth-1:1]});
  assign even_window = even_total_q + AmbigCountWidth'(even_next) -
      AmbigCountWidth'(even_part_q[Quarters-1]);
  assign odd_window = odd_total_q + AmbigCountWidth'(odd_next) -
      AmbigCountWidth'(odd_part_q[Quarters-1]);
  assign block_end = quarter_end && (filled_q >= 3'(Quarters - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_count_q <= '0;
      even_q           <= '0;
      odd_q            <= '0;
    end else if (restart || !active || !lock || quarter_end) begin
      boundary_count_q <= '0;
      even_q           <= '0;
      odd_q            <= '0;
    end else if (boundary_valid) begin
      boundary_count_q <= boundary_count_q + 1'b1;
      even_q           <= even_next;
      odd_q            <= odd_next;
    end
  end

  // QUARTER HISTORY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q     <= '0;
      even_total_q <= '0;
      odd_total_q  <= '0;
      for (int i = 0; i < Quarters; i++) begin
        even_part_q[i] <= '0;
        odd_part_q[i]  <= '0;
      end
    end else if (restart || !active || !lock || history_clear) begin
      filled_q     <= '0;
      even_total_q <= '0;
      odd_total_q  <= '0;
      for (int i = 0; i < Quarters; i++) begin
        even_part_q[i] <= '0;
        odd_part_q[i]  <= '0;
      end
    end else if (quarter_end) begin
      if (filled_q < 3'(Quarters)) filled_q <= filled_q + 1'b1;
      even_total_q   <= even_window;
      odd_total_q    <= odd_window;
      even_part_q[0] <= even_next;
      odd_part_q[0]  <= odd_next;
      for (int i = 1; i < Quarters; i++) begin
        even_part_q[i] <= even_part_q[i-1];
        odd_part_q[i]  <= odd_part_q[i-1];
      end
    end
  end

  // DECISION
  logic signed [AmbigCountWidth+1:0] lead;
  logic        [  AmbigCountWidth:0] lead_magnitude;
  logic                              decisive;
  logic                              winner;
  logic signed [AmbigCountWidth+1:0] half_lead;
  logic        [  AmbigCountWidth:0] half_lead_magnitude;
  logic        [  AmbigCountWidth:0] half_margin;
  logic                              half_end;
  logic                              half_against;
  logic                              drop;
  logic                              resolved_q;
  logic                              mid_parity_q;
  logic        [AmbigCountWidth-1:0] count_even_q;
  logic        [AmbigCountWidth-1:0] count_odd_q;

  assign lead = (AmbigCountWidth + 2)'(even_window) - (AmbigCountWidth + 2)'(odd_window);
  assign lead_magnitude = lead[AmbigCountWidth+1] ? (AmbigCountWidth + 1)'(-lead) :
      (AmbigCountWidth + 1)'(lead);
  assign decisive = lead_magnitude >= (AmbigCountWidth + 1)'(ambig_margin);
  assign winner = lead[AmbigCountWidth+1];

  // HALF-BLOCK DROP
  // The last two quarters alone may also drop a resolution, against the margin
  // divided by sqrt(2) (181/256). Their count spread is smaller by the same
  // factor, so a false drop stays as unlikely as with a whole block, while a
  // slip is seen after three quarters instead of five.
  assign half_lead = (AmbigCountWidth + 2)'(even_next) + (AmbigCountWidth + 2)'(even_part_q[0]) -
      (AmbigCountWidth + 2)'(odd_next) - (AmbigCountWidth + 2)'(odd_part_q[0]);
  assign half_lead_magnitude = half_lead[AmbigCountWidth+1] ? (AmbigCountWidth + 1)'(-half_lead) :
      (AmbigCountWidth + 1)'(half_lead);
  assign half_margin = (AmbigCountWidth + 1)'(({8'd0, ambig_margin} * 16'd181) >> 8);
  assign half_end = quarter_end && (filled_q >= 3'd1);
  assign half_against = half_end && (half_lead_magnitude >= half_margin) &&
      (half_lead[AmbigCountWidth+1] != mid_parity_q);

  // A drop clears the history so that the next resolution rests on a whole
  // block taken after it.
  assign drop = resolved_q && ((block_end && decisive && (winner != mid_parity_q)) || half_against);
  assign history_clear = drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolved_q   <= 1'b0;
      mid_parity_q <= 1'b0;
    end else if (restart || !active) begin
      resolved_q <= 1'b0;
    end else if (drop) begin
      resolved_q <= 1'b0;
    end else if (block_end && decisive && !resolved_q) begin
      resolved_q   <= 1'b1;
      mid_parity_q <= winner;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_even_q <= '0;
      count_odd_q  <= '0;
    end else if (block_end) begin
      count_even_q <= even_window;
      count_odd_q  <= odd_window;
    end
  end

  assign resolved   = resolved_q && active;  // drops with the state
  assign mid_parity = mid_parity_q;
  assign count_even = count_even_q;
  assign count_odd  = count_odd_q;

endmodule
