// Sixteen energy lanes and the reduction of their dwell results.
module apd_acq_energy
  import apd_pkg::*;
  import apd_acq_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  drain_t        [        Groups-1:0] corr_lane_drain,
    input  coh_t          [AcqCorrelators-1:0] corr_lane_shadow,
    input  logic          [     CellWidth-1:0] ctrl_energy_threshold,
    input  logic          [   AcqHypWidth-1:0] ctrl_energy_centre,
    output dwell_result_t                      energy_ctrl_result
);

  // LANES
  // Busy flags are observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [Groups-1:0] lane_busy;
  logic         [Groups-1:0] drain_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [Groups-1:0] lane_done;
  lane_result_t [Groups-1:0] lane_result;

  for (genvar group = 0; group < Groups; group++) begin : g_lane
    assign drain_start[group] = corr_lane_drain[group].valid;

    apd_acq_lane #(
        .Group(group)
    ) u_lane (
        .clk                (clk),
        .rst_n              (rst_n),
        .corr_lane_drain    (corr_lane_drain[group]),
        .corr_lane_shadow   (corr_lane_shadow[group*GroupSize+:GroupSize]),
        .ctrl_lane_threshold(ctrl_energy_threshold),
        .ctrl_lane_centre   (ctrl_energy_centre),
        .lane_energy_busy   (lane_busy[group]),
        .lane_energy_done   (lane_done[group]),
        .lane_energy_result (lane_result[group])
    );
  end

  // DWELL ID OF THE EVALUATED SEGMENT
  logic [DwellIdWidth-1:0] dwell_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_id_q <= '0;
    end else if (corr_lane_drain[0].valid && corr_lane_drain[0].tag.last) begin
      dwell_id_q <= corr_lane_drain[0].tag.dwell_id;
    end
  end

  // LANE REDUCTION
  // The lanes finish together, and a scan over 16 cycles is short against the next dwell.
  logic                           scan_q;
  logic          [GroupWidth-1:0] scan_lane_q;
  lane_result_t                   scan_item;
  logic                           scan_better;
  dwell_result_t                  total_q;

  assign scan_item   = lane_result[scan_lane_q];
  assign scan_better = scan_item.found && (!total_q.found || (scan_item.peak > total_q.peak));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q      <= 1'b0;
      scan_lane_q <= '0;
    end else if ((&lane_done) || scan_q) begin
      scan_q      <= (&lane_done) || (scan_lane_q != GroupWidth'(Groups - 1));
      scan_lane_q <= (&lane_done) ? '0 : scan_lane_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (&lane_done) begin
      total_q          <= '0;
      total_q.dwell_id <= dwell_id_q;
    end else if (scan_q) begin
      if (scan_better) begin
        total_q.found <= 1'b1;
        total_q.peak  <= scan_item.peak;
        total_q.index <= scan_item.index;
      end
      total_q.energy_sum <= total_q.energy_sum + SumWidth'(scan_item.energy_sum);
      total_q.crossings  <= total_q.crossings + CountWidth'(scan_item.crossings);
    end
  end

  logic result_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= scan_q && (scan_lane_q == GroupWidth'(Groups - 1));
    end
  end

  always_comb begin
    energy_ctrl_result       = total_q;
    energy_ctrl_result.valid = result_valid_q;
  end

endmodule
