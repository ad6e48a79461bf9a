// Reset synchronizer, asserts asynchronously and releases on the clock.
module apd_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [Stages-1:0] sync_chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain_q <= '0;
    end else begin
      sync_chain_q <= {sync_chain_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_chain_q[Stages-1];

endmodule
