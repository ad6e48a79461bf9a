// Simulation model of the ASAP7 fakeram7_64x21 one-port RAM macro.
module fakeram7_64x21 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);

  logic [20:0] words[64];

  // Registered read, as the Liberty file times rd_out from the rising clock edge. A write
  // leaves rd_out unchanged, since the single port cannot read in the same cycle.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        words[addr_in] <= wd_in;
      end else begin
        rd_out <= words[addr_in];
      end
    end
  end

endmodule
