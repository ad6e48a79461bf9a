// Energy lane of one correlator group with its register file of noncoherent cells.
module apd_acq_lane
  import apd_pkg::*;
  import apd_acq_pkg::*;
#(
    parameter int unsigned Group = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  coh_t                         corr_lane_shadow,     // member in the select stage
    input  lane_ctrl_t                   energy_lane_ctrl,
    input  logic                         energy_lane_window,   // evaluated cell is in the window
    input  logic         [CellWidth-1:0] ctrl_lane_threshold,
    output lane_result_t                 lane_energy_result
);

  lane_ctrl_t ctrl;

  assign ctrl = energy_lane_ctrl;

  // SHADOW SELECT
  coh_t shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
    end else if (ctrl.select) begin
      shadow_q <= corr_lane_shadow;
    end
  end

  // POWER
  logic [PowerWidth-1:0] power_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_q <= '0;
    end else if (ctrl.square) begin
      power_q <= power(shadow_q, ctrl.half);
    end
  end

  // SEGMENT ENERGY
  logic [EnergyWidth-1:0] energy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_q <= '0;
    end else if (ctrl.scale) begin
      energy_q <= EnergyWidth'(power_q >> ctrl.shift);
    end
  end

  // CELL REGISTER FILE
  logic [  RfWidth-1:0] rd_data;
  logic [CellWidth-1:0] cell_q;
  logic [CellWidth-1:0] cell_low_q;

  apd_rf_1r1w #(
      .Depth(CellRows),
      .Width(RfWidth)
  ) u_cells (
      .clk    (clk),
      .rd_en  (ctrl.rd_en),
      .rd_addr(ctrl.rd_addr),
      .rd_data(rd_data),
      .wr_en  (ctrl.wr_en),
      .wr_addr(ctrl.wr_addr),
      .wr_data({cell_q, cell_low_q})
  );

  // READ-MODIFY-WRITE
  // The even member reads the row, and the odd member completes it one cycle later. The row is
  // written from cell_q and cell_low_q in the cycle after the odd member.
  logic [CellWidth-1:0] old_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_q <= '0;
    end else if (ctrl.update) begin
      cell_q <= next_cell(ctrl.load, ctrl.odd ? old_high_q : rd_data[CellWidth-1:0], energy_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_low_q <= '0;
      old_high_q <= '0;
    end else if (ctrl.update) begin
      if (ctrl.odd) begin
        cell_low_q <= cell_q;
      end else begin
        old_high_q <= rd_data[RfWidth-1:CellWidth];
      end
    end
  end

  // RUNNING MAXIMUM, SUM AND CROSSINGS
  // Cells arrive in pass order and then correlator order, so a strict compare keeps the earlier
  // cell on a tie.
  lane_result_t result_q;
  logic         better;

  assign better = energy_lane_window && (!result_q.found || (cell_q > result_q.peak));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else if (ctrl.clear) begin
      result_q <= '0;
    end else if (ctrl.evaluate) begin
      if (better) begin
        result_q.found <= 1'b1;
        result_q.peak  <= cell_q;
        result_q.index <= {GroupWidth'(Group), ctrl.eval_member, ctrl.eval_pass};
      end
      result_q.energy_sum <= result_q.energy_sum + LaneSumWidth'(cell_q);
      result_q.crossings  <= result_q.crossings + LaneCountWidth'(cell_q > ctrl_lane_threshold);
    end
  end

  assign lane_energy_result = result_q;

endmodule
