// Two-flop synchronizer for a level from outside the clock domain.
module apd_sync_2ff #(
    parameter int unsigned Width = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] async_sync_level,
    output logic [Width-1:0] sync_level_q
);

  logic [Width-1:0] meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q       <= '0;
      sync_level_q <= '0;
    end else begin
      meta_q       <= async_sync_level;
      sync_level_q <= meta_q;
    end
  end

endmodule
