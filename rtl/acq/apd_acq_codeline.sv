// Code line with fixed taps and bidirectional shifts, its snapshot, and the replay fanout tree.
module apd_acq_codeline
  import apd_pkg::*;
  import apd_acq_pkg::*;
#(
    parameter  int unsigned Correlators = AcqCorrelators,
    localparam int unsigned GroupCount  = Correlators / GroupSize
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  replay_ctrl_t                   segment_line_ctrl_p1,
    input  seg_word_t                      segment_line_word_p1,
    output replay_t      [ GroupCount-1:0] line_corr_replay_p4,
    output logic         [Correlators-1:0] line_corr_code_p4
);

  // Position p of the line holds the half-chip c[h - 1 + (AcqWays - 1) - s - p] while pass s
  // replays a sample with step count h, so correlator j reads the fixed position
  // AcqWays j + AcqWays - 1. Odd passes replay the segment backwards. The line therefore moves by
  // at most one position per sample and is reloaded from the snapshot only at a segment start.
  // Positions below AcqWays - 1 - s hold no chip of interest. The extension above the last tap
  // keeps the chips that a pass moves past the top and the passes after it bring back.
  localparam int unsigned Extension = AcqWays + SegLenMax - 2;
  localparam int unsigned LineReach = GroupCount * LineSlice + Extension;

  logic [LineReach-1:0] line_q;
  logic [LineReach-1:0] snapshot_q;

  // Each group has its own copy of the replay controls at every stage, so no control net
  // drives more than one line slice or one group of correlators.
  for (genvar group = 0; group < GroupCount; group++) begin : g_group
    localparam int unsigned Low = group * LineSlice;
    localparam int unsigned Width = (group == GroupCount - 1) ? LineSlice + Extension : LineSlice;

    (* keep = "true" *)replay_t                 replay_p2_q;
    (* keep = "true" *)replay_t                 replay_p3_q;
    (* keep = "true" *)replay_t                 replay_p4_q;
    logic                    reverse;
    logic                    start;
    logic                    load;
    logic                    load_raise;
    logic                    raise;
    logic                    lower;
    logic                    hold;
    logic                    first_done;
    logic                    line_below;
    logic                    snapshot_below;
    logic                    line_above;
    logic    [    Width-1:0] raised;
    logic    [    Width-1:0] snapshot_raised;
    logic    [    Width-1:0] lowered;
    logic    [    Width-1:0] slice_q;
    logic    [    Width-1:0] snapshot_slice_q;
    logic                    fresh_q;
    logic                    capture_q;
    logic    [GroupSize-1:0] code_q;

    // FANOUT LEVEL 1
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        replay_p2_q <= '0;
      end else if (segment_line_ctrl_p1.valid || replay_p2_q.ctrl.valid) begin
        replay_p2_q.ctrl <= segment_line_ctrl_p1;
        replay_p2_q.word <= segment_line_word_p1;
      end
    end

    // LINE OPERATION
    // A backward pass undoes the step of the sample replayed before, which is in stage 3. A
    // segment start reloads the snapshot only when the line has moved since the snapshot was
    // taken, since the snapshot is written one cycle after the end of pass 0.
    assign reverse = replay_p2_q.ctrl.pass[0];
    assign start = replay_p2_q.ctrl.first && (replay_p2_q.ctrl.pass == '0);
    assign load = start && !fresh_q && !replay_p2_q.word.step;
    assign load_raise = start && !fresh_q && replay_p2_q.word.step;
    assign raise = replay_p2_q.word.step && !reverse && (start ? fresh_q : !replay_p2_q.ctrl.first);
    assign lower = replay_p2_q.ctrl.first ? !start : (reverse && replay_p3_q.word.step);
    assign hold = !(load || load_raise || raise || lower);

    if (group == 0) begin : g_head
      assign line_below     = replay_p2_q.word.prompt;
      assign snapshot_below = replay_p2_q.word.prompt;
    end else begin : g_below
      assign line_below     = line_q[Low-1];
      assign snapshot_below = snapshot_q[Low-1];
    end

    if (group == GroupCount - 1) begin : g_top
      assign line_above = 1'b0;
    end else begin : g_above
      assign line_above = line_q[Low+Width];
    end

    // SHIFTED LINES
    // A new half-chip enters at position AcqWays - 1 - s, the position of tap 0 in pass s.
    always_comb begin
      raised          = {slice_q[Width-2:0], line_below};
      snapshot_raised = {snapshot_slice_q[Width-2:0], snapshot_below};
      if (group == 0) begin
        for (int position = 1; position < AcqWays; position++) begin
          if (replay_p2_q.ctrl.pass == PassWidth'(AcqWays - 1 - position)) begin
            raised[position]          = replay_p2_q.word.prompt;
            snapshot_raised[position] = replay_p2_q.word.prompt;
          end
        end
      end
      lowered = {line_above, slice_q[Width-1:1]};
    end

    // LINE SLICE
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_q <= '0;
      end else if (replay_p2_q.ctrl.valid) begin
        slice_q <= ({Width{load}} & snapshot_slice_q) | ({Width{load_raise}} & snapshot_raised)
            | ({Width{raise}} & raised) | ({Width{lower}} & lowered) | ({Width{hold}} & slice_q);
      end
    end

    // SNAPSHOT
    // After pass 0 the line holds every step of the segment at the tap offset of pass 0.
    assign first_done = replay_p2_q.ctrl.last && (replay_p2_q.ctrl.pass == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_q <= 1'b1;
      end else if (replay_p2_q.ctrl.valid) begin
        fresh_q <= first_done;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        capture_q <= 1'b0;
      end else if (replay_p2_q.ctrl.valid || capture_q) begin
        capture_q <= replay_p2_q.ctrl.valid && first_done;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snapshot_slice_q <= '0;
      end else if (capture_q) begin
        snapshot_slice_q <= slice_q;
      end
    end

    assign line_q[Low+:Width]     = slice_q;
    assign snapshot_q[Low+:Width] = snapshot_slice_q;

    // FANOUT LEVEL 2
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        replay_p3_q <= '0;
      end else if (replay_p2_q.ctrl.valid || replay_p3_q.ctrl.valid) begin
        replay_p3_q <= replay_p2_q;
      end
    end

    // TAPS AND FANOUT LEVEL 3
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        replay_p4_q <= '0;
      end else if (replay_p3_q.ctrl.valid || replay_p4_q.ctrl.valid) begin
        replay_p4_q <= replay_p3_q;
      end
    end

    for (genvar member = 0; member < GroupSize; member++) begin : g_member
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          code_q[member] <= 1'b0;
        end else if (replay_p3_q.ctrl.valid && replay_p3_q.ctrl.tag.active) begin
          code_q[member] <= slice_q[member*AcqWays+AcqWays-1];
        end
      end
    end

    assign line_corr_replay_p4[group] = replay_p4_q;
    assign line_corr_code_p4[group*GroupSize+:GroupSize] = code_q;
  end

endmodule
