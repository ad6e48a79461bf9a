// Early and late correlators with the pre-lock cut and the power stage.
module apd_dll_corr
  import apd_pkg::*;
  import apd_dll_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              mode_corr_off,
    input  logic              mode_corr_cut,         // pieces end after PieceLen samples
    input  logic        [3:0] hostif_corr_shift,
    input  replica_t          codegen_corr_replica,
    input  logic              symsync_corr_end,      // half-symbol end strobe
    input  logic              timer_corr_close,      // take and clear the powers
    output power_pair_t       corr_disc_power_q
);

  localparam logic signed [CorrWidth-1:0] CorrMax = {1'b0, {(CorrWidth - 1) {1'b1}}};
  localparam logic signed [CorrWidth-1:0] CorrMin = {1'b1, {(CorrWidth - 1) {1'b0}}};
  localparam logic signed [CorrWidth-1:0] ReqMax = CorrWidth'((1 << (ReqWidth - 1)) - 1);
  localparam logic signed [CorrWidth-1:0] ReqMin = -CorrWidth'(1 << (ReqWidth - 1));
  localparam logic [PowerWidth-1:0] PowerMax = '1;
  localparam int unsigned SquareWidth = 2 * ReqWidth - 1;

  corr_pair_t                        acc_q;
  logic        [PieceCountWidth-1:0] count_q;
  corr_pair_t                        piece_q;
  logic        [                3:0] seq_q;  // one bit per sum in flight
  logic                              req_late_q;
  logic signed [       ReqWidth-1:0] req_q;
  logic                              square_late_q;
  logic        [    SquareWidth-1:0] square_q;
  logic                              square_valid_q;
  logic                              req_valid_q;

  logic                              take;
  corr_pair_t                        acc_next;
  logic        [PieceCountWidth-1:0] count_next;
  logic                              cut;
  logic                              dump;
  logic signed [      CorrWidth-1:0] selected;
  logic signed [      CorrWidth-1:0] shifted;
  logic        [       PowerWidth:0] power_sum;
  logic                              unused_replica;

  function automatic logic signed [CorrWidth-1:0] sat_add(input logic signed [CorrWidth-1:0] acc,
                                                          input logic signed [BbWidth-1:0] sample,
                                                          input logic chip);
    logic signed [CorrWidth:0] sum;
    sum = (CorrWidth + 1)'(acc) + (chip ? -(CorrWidth + 1)'(sample) : (CorrWidth + 1)'(sample));
    if (sum > (CorrWidth + 1)'(CorrMax)) return CorrMax;
    if (sum < (CorrWidth + 1)'(CorrMin)) return CorrMin;
    return CorrWidth'(sum);
  endfunction

  assign unused_replica = ^{codegen_corr_replica.prompt, codegen_corr_replica.shaped,
                            codegen_corr_replica.step, codegen_corr_replica.epoch,
                            codegen_corr_replica.phase};

  // SAMPLE FLOW
  assign take = codegen_corr_replica.valid & ~codegen_corr_replica.slewing & ~mode_corr_off;

  always_comb begin
    acc_next   = acc_q;
    count_next = count_q;
    if (take) begin
      acc_next.early.re =
          sat_add(acc_q.early.re, codegen_corr_replica.sample.re, codegen_corr_replica.early);
      acc_next.early.im =
          sat_add(acc_q.early.im, codegen_corr_replica.sample.im, codegen_corr_replica.early);
      acc_next.late.re =
          sat_add(acc_q.late.re, codegen_corr_replica.sample.re, codegen_corr_replica.late);
      acc_next.late.im =
          sat_add(acc_q.late.im, codegen_corr_replica.sample.im, codegen_corr_replica.late);
      if (count_q != '1) count_next = count_q + 1'b1;
    end
  end

  // PIECES
  // An empty piece at the end of a half-symbol adds nothing, so it is not
  // dumped. The power stage then never sees two pieces within a few cycles.
  assign cut  = take & mode_corr_cut & (count_next >= PieceCountWidth'(PieceLen));
  assign dump = cut | (symsync_corr_end & (count_next != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q   <= '0;
      count_q <= '0;
    end else if (mode_corr_off | dump | symsync_corr_end) begin
      acc_q   <= '0;
      count_q <= '0;
    end else if (take) begin
      acc_q   <= acc_next;
      count_q <= count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_q <= '0;
    end else if (dump) begin
      piece_q <= acc_next;
    end
  end

  // POWER STAGE
  // The four sums leave the piece register one per cycle, early first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (mode_corr_off) begin
      seq_q <= '0;
    end else begin
      seq_q <= {seq_q[2:0], dump};
    end
  end

  always_comb begin
    if (seq_q[0]) selected = piece_q.early.re;
    else if (seq_q[1]) selected = piece_q.early.im;
    else if (seq_q[2]) selected = piece_q.late.re;
    else selected = piece_q.late.im;
  end

  assign shifted = selected >>> hostif_corr_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q       <= '0;
      req_late_q  <= 1'b0;
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= (|seq_q) & ~mode_corr_off;
      if (|seq_q) begin
        req_late_q <= seq_q[2] | seq_q[3];
        if (shifted > ReqMax) req_q <= ReqWidth'(ReqMax);
        else if (shifted < ReqMin) req_q <= ReqWidth'(ReqMin);
        else req_q <= ReqWidth'(shifted);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_q       <= '0;
      square_late_q  <= 1'b0;
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= req_valid_q & ~mode_corr_off;
      if (req_valid_q) begin
        square_q      <= SquareWidth'(req_q * req_q);
        square_late_q <= req_late_q;
      end
    end
  end

  assign power_sum = square_late_q ? {1'b0, corr_disc_power_q.late} + (PowerWidth + 1)'(square_q)
                                     : {1'b0, corr_disc_power_q.early} + (PowerWidth + 1)'(square_q);

  // NONCOHERENT SUMS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_disc_power_q <= '0;
    end else if (mode_corr_off | timer_corr_close) begin
      corr_disc_power_q <= '0;
    end else if (square_valid_q) begin
      if (square_late_q) begin
        corr_disc_power_q.late <= power_sum[PowerWidth] ? PowerMax : power_sum[PowerWidth-1:0];
      end else begin
        corr_disc_power_q.early <= power_sum[PowerWidth] ? PowerMax : power_sum[PowerWidth-1:0];
      end
    end
  end

endmodule
