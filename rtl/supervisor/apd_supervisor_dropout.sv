// Counts consecutive evaluation intervals in which one lock indication is missing.
module apd_supervisor_dropout (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        supervisor_dropout_watch,  // the current state relies on this lock
    input  logic        chain_dropout_lock,
    input  logic        symsync_dropout_hsym,      // half-symbol strobe
    input  logic [15:0] hostif_dropout_eval_len,   // half-symbols per interval
    input  logic [ 7:0] hostif_dropout_count,      // missing intervals before a dropout
    output logic        dropout_supervisor_lost    // combinational, valid with the strobe
);

  logic [15:0] eval_count_q;
  logic        interval_end;
  logic        seen_q;
  logic        missing;
  logic [ 7:0] miss_q;
  logic [ 7:0] miss_next;
  logic [ 7:0] limit;

  // A length or count of zero behaves as one
  assign limit = (hostif_dropout_count == '0) ? 8'd1 : hostif_dropout_count;

  // INTERVALS
  // Intervals start with the watch, and a shortened eval_len ends the current one at once.
  assign interval_end = {1'b0, eval_count_q} + 17'd1 >= {1'b0, hostif_dropout_eval_len};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_count_q <= '0;
    end else if (!supervisor_dropout_watch) begin
      eval_count_q <= '0;
    end else if (symsync_dropout_hsym) begin
      eval_count_q <= interval_end ? '0 : eval_count_q + 1'b1;
    end
  end

  // PRESENCE IN THE CURRENT INTERVAL
  assign missing   = ~(seen_q | chain_dropout_lock);
  assign miss_next = (miss_q == '1) ? miss_q : miss_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
    end else if (!supervisor_dropout_watch) begin
      seen_q <= 1'b0;
    end else if (symsync_dropout_hsym) begin
      seen_q <= ~interval_end & (seen_q | chain_dropout_lock);
    end
  end

  // CONSECUTIVE MISSING INTERVALS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= '0;
    end else if (!supervisor_dropout_watch) begin
      miss_q <= '0;
    end else if (symsync_dropout_hsym & interval_end) begin
      miss_q <= missing ? miss_next : '0;
    end
  end

  assign dropout_supervisor_lost = supervisor_dropout_watch & symsync_dropout_hsym & interval_end
                                 & missing & (miss_next >= limit);

endmodule
