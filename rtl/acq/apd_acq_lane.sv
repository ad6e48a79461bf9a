// Energy lane of one correlator group with its register file of noncoherent cells.
module apd_acq_lane
  import apd_pkg::*;
  import apd_acq_pkg::*;
#(
    parameter int unsigned Group = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  drain_t                         corr_lane_drain,
    input  coh_t         [  GroupSize-1:0] corr_lane_shadow,
    input  logic         [  CellWidth-1:0] ctrl_lane_threshold,
    input  logic         [AcqHypWidth-1:0] ctrl_lane_centre,
    output logic                           lane_energy_busy,
    output logic                           lane_energy_done,
    output lane_result_t                   lane_energy_result
);

  typedef struct packed {
    logic                   valid;
    logic [MemberWidth-1:0] member;
    logic [PassWidth-1:0]   pass;
    seg_tag_t               tag;
  } element_t;

  // SHADOW SELECT
  logic     [MemberWidth-1:0] member_q;
  logic                       busy_q;
  logic                       select;
  logic     [MemberWidth-1:0] member;
  /* verilator lint_off UNUSEDSIGNAL */
  drain_t                     drain_q;  // pass and tag only
  /* verilator lint_on UNUSEDSIGNAL */
  element_t                   select_q;
  coh_t                       shadow_q;

  assign select = corr_lane_drain.valid || busy_q;
  assign member = corr_lane_drain.valid ? '0 : member_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
      busy_q   <= 1'b0;
      drain_q  <= '0;
    end else if (select) begin
      member_q <= member + 1'b1;
      busy_q   <= (member != MemberWidth'(GroupSize - 1));
      if (corr_lane_drain.valid) begin
        drain_q <= corr_lane_drain;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
      shadow_q <= '0;
    end else if (select || select_q.valid) begin
      select_q.valid  <= select;
      select_q.member <= member;
      select_q.pass   <= corr_lane_drain.valid ? corr_lane_drain.pass : drain_q.pass;
      select_q.tag    <= corr_lane_drain.valid ? corr_lane_drain.tag : drain_q.tag;
      shadow_q        <= corr_lane_shadow[member];
    end
  end

  assign lane_energy_busy = busy_q;

  // SQUARES AND READ REQUEST
  element_t                      square_q;
  logic        [ PowerWidth-2:0] square_re_q;
  logic        [ PowerWidth-2:0] square_im_q;
  logic                          rd_en_q;
  logic        [   RowWidth-1:0] rd_addr_q;
  logic        [   RowWidth-1:0] select_row;
  logic        [AcqHypWidth-1:0] select_index;
  logic signed [  AcqHypWidth:0] select_offset;
  logic                          select_window;
  logic                          square_window_q;

  assign select_row = {select_q.pass, select_q.member[MemberWidth-1:1]};
  assign select_index = {GroupWidth'(Group), select_q.member, select_q.pass};
  assign select_offset = $signed({1'b0, select_index}) - $signed({1'b0, ctrl_lane_centre});
  assign select_window = ((select_offset + (AcqHypWidth + 1)'(VerifyWindow))
      <= (AcqHypWidth + 1)'(2 * VerifyWindow));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_q        <= '0;
      square_re_q     <= '0;
      square_im_q     <= '0;
      square_window_q <= 1'b0;
      rd_en_q         <= 1'b0;
      rd_addr_q       <= '0;
    end else if (select_q.valid || square_q.valid) begin
      square_q        <= select_q;
      square_re_q     <= square(shadow_q.re);
      square_im_q     <= square(shadow_q.im);
      square_window_q <= !select_q.tag.verify || select_window;
      rd_en_q         <= select_q.valid && !select_q.tag.load && !select_q.member[0];
      rd_addr_q       <= select_row;
    end
  end

  // SEGMENT ENERGY
  element_t                  energy_q;
  logic     [PowerWidth-1:0] energy_value_q;
  logic                      energy_window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_q        <= '0;
      energy_value_q  <= '0;
      energy_window_q <= 1'b0;
    end else if (square_q.valid || energy_q.valid) begin
      energy_q        <= square_q;
      energy_value_q  <= scale_power(square_re_q, square_im_q, square_q.tag.energy_shift);
      energy_window_q <= square_window_q;
    end
  end

  // CELL REGISTER FILE
  logic [ RfWidth-1:0] rd_data;
  logic                wr_en_q;
  logic [RowWidth-1:0] wr_addr_q;
  logic [ RfWidth-1:0] wr_data_q;

  apd_rf_1r1w #(
      .Depth(CellRows),
      .Width(RfWidth)
  ) u_cells (
      .clk    (clk),
      .rd_en  (rd_en_q),
      .rd_addr(rd_addr_q),
      .rd_data(rd_data),
      .wr_en  (wr_en_q),
      .wr_addr(wr_addr_q),
      .wr_data(wr_data_q)
  );

  // READ-MODIFY-WRITE
  // The even member reads the row, and the odd member completes it one cycle later and writes it.
  logic     [CellWidth-1:0] cell_low_q;
  logic     [CellWidth-1:0] old_high_q;
  logic                     window_low_q;
  logic     [CellWidth-1:0] cell_next;
  element_t                 write_q;
  logic                     window_high_q;
  logic                     write_window_low_q;

  always_comb begin
    if (energy_q.tag.load) begin
      cell_next = CellWidth'(energy_value_q);
    end else if (!energy_q.member[0]) begin
      cell_next = add_saturate(rd_data[CellWidth-1:0], energy_value_q);
    end else begin
      cell_next = add_saturate(old_high_q, energy_value_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_low_q   <= '0;
      old_high_q   <= '0;
      window_low_q <= 1'b0;
    end else if (energy_q.valid && !energy_q.member[0]) begin
      cell_low_q   <= cell_next;
      old_high_q   <= rd_data[RfWidth-1:CellWidth];
      window_low_q <= energy_window_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q            <= 1'b0;
      wr_addr_q          <= '0;
      wr_data_q          <= '0;
      write_q            <= '0;
      window_high_q      <= 1'b0;
      write_window_low_q <= 1'b0;
    end else if (energy_q.valid || wr_en_q) begin
      wr_en_q            <= energy_q.valid && energy_q.member[0];
      wr_addr_q          <= {energy_q.pass, energy_q.member[MemberWidth-1:1]};
      wr_data_q          <= {cell_next, cell_low_q};
      write_q            <= energy_q;
      write_q.valid      <= energy_q.valid && energy_q.member[0];
      window_high_q      <= energy_window_q;
      write_window_low_q <= window_low_q;
    end
  end

  // PAIR EVALUATION
  // The low cell wins a tie, so the maximum goes to the smaller correlator.
  logic     [  CellWidth-1:0] cell_low;
  logic     [  CellWidth-1:0] cell_high;
  logic                       pick_high;
  /* verilator lint_off UNUSEDSIGNAL */
  element_t                   pair_q;  // the tag is not needed past the write
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       pair_found_q;
  logic     [  CellWidth-1:0] pair_peak_q;
  logic     [AcqHypWidth-1:0] pair_index_q;
  logic     [    CellWidth:0] pair_sum_q;
  logic     [            1:0] pair_cross_q;

  assign cell_low  = wr_data_q[CellWidth-1:0];
  assign cell_high = wr_data_q[RfWidth-1:CellWidth];
  assign pick_high = window_high_q && (!write_window_low_q || (cell_high > cell_low));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q       <= '0;
      pair_found_q <= 1'b0;
      pair_peak_q  <= '0;
      pair_index_q <= '0;
      pair_sum_q   <= '0;
      pair_cross_q <= '0;
    end else if ((write_q.valid && write_q.tag.last) || pair_q.valid) begin
      pair_q <= write_q;
      pair_q.valid <= write_q.valid && write_q.tag.last;
      pair_found_q <= window_high_q || write_window_low_q;
      pair_peak_q <= pick_high ? cell_high : cell_low;
      pair_index_q <= {
        GroupWidth'(Group), write_q.member[MemberWidth-1:1], pick_high, write_q.pass
      };
      pair_sum_q <= (CellWidth + 1)'(cell_low) + (CellWidth + 1)'(cell_high);
      pair_cross_q <= 2'(cell_low > ctrl_lane_threshold) + 2'(cell_high > ctrl_lane_threshold);
    end
  end

  // RUNNING MAXIMUM, SUM AND CROSSINGS
  logic         clear;
  logic         pair_better;
  lane_result_t result_q;
  logic         done_q;
  logic         pair_closes;

  assign clear = corr_lane_drain.valid && corr_lane_drain.tag.last && (corr_lane_drain.pass == '0);
  assign pair_better = pair_found_q && (!result_q.found || (pair_peak_q > result_q.peak));
  assign pair_closes = pair_q.valid && (pair_q.pass == PassWidth'(AcqWays - 1))
      && (pair_q.member == MemberWidth'(GroupSize - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (clear) begin
      result_q <= '0;
    end else if (pair_q.valid) begin
      if (pair_better) begin
        result_q.found <= 1'b1;
        result_q.peak  <= pair_peak_q;
        result_q.index <= pair_index_q;
      end
      result_q.energy_sum <= result_q.energy_sum + LaneSumWidth'(pair_sum_q);
      result_q.crossings  <= result_q.crossings + LaneCountWidth'(pair_cross_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= pair_closes;
    end
  end

  assign lane_energy_done   = done_q;
  assign lane_energy_result = result_q;

endmodule
