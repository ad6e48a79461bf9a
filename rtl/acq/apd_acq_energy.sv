// Drain sequencer, sixteen energy lanes and the reduction of their dwell results.
module apd_acq_energy
  import apd_pkg::*;
  import apd_acq_pkg::*;
#(
    parameter  int unsigned Correlators = AcqCorrelators,
    localparam int unsigned GroupCount  = Correlators / GroupSize
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  drain_t                         corr_energy_drain,
    input  coh_t          [GroupCount-1:0] corr_lane_shadow,
    input  logic          [ CellWidth-1:0] ctrl_energy_threshold,
    input  window_t                        ctrl_energy_window,
    output dwell_result_t                  energy_ctrl_result
);

  typedef struct packed {
    logic                   valid;
    logic [MemberWidth-1:0] member;
    logic [PassWidth-1:0]   pass;
    seg_tag_t               tag;
  } element_t;

  // DRAIN SEQUENCER
  // Every group ends its pass in the same cycle, so one sequencer serves all lanes.
  logic                       busy_q;
  logic     [MemberWidth-1:0] member_q;
  /* verilator lint_off UNUSEDSIGNAL */
  drain_t                     drain_q;  // pass and tag only
  /* verilator lint_on UNUSEDSIGNAL */
  element_t                   element;
  logic                       clear;

  always_comb begin
    element.valid  = corr_energy_drain.valid || busy_q;
    element.member = corr_energy_drain.valid ? '0 : member_q;
    element.pass   = corr_energy_drain.valid ? corr_energy_drain.pass : drain_q.pass;
    element.tag    = corr_energy_drain.valid ? corr_energy_drain.tag : drain_q.tag;
  end

  assign clear = corr_energy_drain.valid && corr_energy_drain.tag.last
      && (corr_energy_drain.pass == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
      busy_q   <= 1'b0;
      drain_q  <= '0;
    end else if (element.valid) begin
      member_q <= element.member + 1'b1;
      busy_q   <= (element.member != MemberWidth'(GroupSize - 1));
      if (corr_energy_drain.valid) begin
        drain_q <= corr_energy_drain;
      end
    end
  end

  // STAGE REGISTERS
  element_t [4:1] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (element.valid || (stage_q[1].valid || stage_q[2].valid || stage_q[3].valid
                                   || stage_q[4].valid)) begin
      stage_q <= {stage_q[3:1], element};
    end
  end

  // REGISTER-FILE PORTS
  logic                rd_en_q;
  logic [RowWidth-1:0] rd_addr_q;
  logic                wr_en_q;
  logic [RowWidth-1:0] wr_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q   <= 1'b0;
      rd_addr_q <= '0;
      wr_en_q   <= 1'b0;
      wr_addr_q <= '0;
    end else if (stage_q[1].valid || stage_q[3].valid || rd_en_q || wr_en_q) begin
      rd_en_q   <= stage_q[1].valid && !stage_q[1].tag.load && !stage_q[1].member[0];
      rd_addr_q <= {stage_q[1].pass, stage_q[1].member[MemberWidth-1:1]};
      wr_en_q   <= stage_q[3].valid && stage_q[3].member[0];
      wr_addr_q <= {stage_q[3].pass, stage_q[3].member[MemberWidth-1:1]};
    end
  end

  // LANE CONTROLS
  lane_ctrl_t lane_ctrl;

  always_comb begin
    lane_ctrl.select      = element.valid;
    lane_ctrl.square      = stage_q[1].valid;
    lane_ctrl.half        = power_half(stage_q[1].tag.energy_shift);
    lane_ctrl.scale       = stage_q[2].valid;
    lane_ctrl.shift       = stage_q[2].tag.energy_shift;
    lane_ctrl.update      = stage_q[3].valid;
    lane_ctrl.load        = stage_q[3].tag.load;
    lane_ctrl.odd         = stage_q[3].member[0];
    lane_ctrl.rd_en       = rd_en_q;
    lane_ctrl.rd_addr     = rd_addr_q;
    lane_ctrl.wr_en       = wr_en_q;
    lane_ctrl.wr_addr     = wr_addr_q;
    lane_ctrl.clear       = clear;
    lane_ctrl.evaluate    = stage_q[4].valid && stage_q[4].tag.last;
    lane_ctrl.eval_member = stage_q[4].member;
    lane_ctrl.eval_pass   = stage_q[4].pass;
  end

  // VERIFY WINDOW
  // Each window hypothesis names one lane and one cell of the pass being evaluated.
  logic [Groups-1:0] window_lanes;

  always_comb begin
    window_lanes = stage_q[4].tag.verify ? '0 : '1;
    for (int offset = 0; offset < WindowSize; offset++) begin
      if (ctrl_energy_window[offset].valid && (ctrl_energy_window[offset].index[AcqHypWidth-GroupWidth-1:0]
                                               == {stage_q[4].member, stage_q[4].pass})) begin
        window_lanes[ctrl_energy_window[offset].index[AcqHypWidth-1-:GroupWidth]] = 1'b1;
      end
    end
  end

  // LANES
  lane_result_t [GroupCount-1:0] lane_result;

  for (genvar group = 0; group < GroupCount; group++) begin : g_lane
    apd_acq_lane #(
        .Group(group)
    ) u_lane (
        .clk                (clk),
        .rst_n              (rst_n),
        .corr_lane_shadow   (corr_lane_shadow[group]),
        .energy_lane_ctrl   (lane_ctrl),
        .energy_lane_window (window_lanes[group]),
        .ctrl_lane_threshold(ctrl_energy_threshold),
        .lane_energy_result (lane_result[group])
    );
  end

  // DWELL ID OF THE EVALUATED SEGMENT
  logic [DwellIdWidth-1:0] dwell_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_id_q <= '0;
    end else if (clear) begin
      dwell_id_q <= corr_energy_drain.tag.dwell_id;
    end
  end

  // LANE DONE
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else if (lane_ctrl.evaluate || done_q) begin
      done_q <= lane_ctrl.evaluate && (stage_q[4].pass == PassWidth'(AcqWays - 1))
          && (stage_q[4].member == MemberWidth'(GroupSize - 1));
    end
  end

  // LANE REDUCTION
  // The lanes finish together, and a scan over 16 cycles is short against the next dwell. A
  // reduced build scales its sum up to the full count of cells, so the mean is that of the cells
  // it holds.
  localparam int unsigned SumScale = $clog2(Groups / GroupCount);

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
    end else if (done_q || scan_q) begin
      scan_q      <= done_q || (scan_lane_q != GroupWidth'(GroupCount - 1));
      scan_lane_q <= done_q ? '0 : scan_lane_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (done_q) begin
      total_q          <= '0;
      total_q.dwell_id <= dwell_id_q;
    end else if (scan_q) begin
      if (scan_better) begin
        total_q.found <= 1'b1;
        total_q.peak  <= scan_item.peak;
        total_q.index <= scan_item.index;
      end
      total_q.energy_sum <= total_q.energy_sum + (SumWidth'(scan_item.energy_sum) << SumScale);
      total_q.crossings  <= total_q.crossings + CountWidth'(scan_item.crossings);
    end
  end

  logic result_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else if (scan_q || result_valid_q) begin
      result_valid_q <= scan_q && (scan_lane_q == GroupWidth'(GroupCount - 1));
    end
  end

  always_comb begin
    energy_ctrl_result       = total_q;
    energy_ctrl_result.valid = result_valid_q;
  end

endmodule
