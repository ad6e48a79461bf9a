// Code snapshot, working line, tap multiplexers and the replay fanout tree.
module apd_acq_codeline
  import apd_pkg::*;
  import apd_acq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  replay_ctrl_t                      segment_line_ctrl_p1,
    input  seg_word_t                         segment_line_word_p1,
    output replay_t      [        Groups-1:0] line_corr_replay_p4,
    output logic         [AcqCorrelators-1:0] line_corr_code_p4
);

  function automatic logic [LineSlice-1:0] advance_slice(input logic [LineSlice-1:0] base,
                                                         input logic carry, input logic step);
    return step ? {base[LineSlice-2:0], carry} : base;
  endfunction

  // Tap t of the line holds the prompt half-chip that was current t steps ago.
  logic [LineLength-1:0] line_q;
  logic [LineLength-1:0] snapshot_q;

  // Each group has its own copy of the replay controls at every stage, so no control net
  // drives more than one line slice or one group of correlators.
  for (genvar group = 0; group < Groups; group++) begin : g_group
    localparam int unsigned Low = group * LineSlice;

    (* keep = "true" *)replay_t                 replay_p2_q;
    (* keep = "true" *)replay_t                 replay_p3_q;
    (* keep = "true" *)replay_t                 replay_p4_q;
    logic    [LineSlice-1:0] slice_q;
    logic    [LineSlice-1:0] snapshot_slice_q;
    logic                    carry;
    logic                    snapshot_en;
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

    // LINE SLICE
    // Every pass restarts from the snapshot, and the carry comes from the slice below. The shift
    // sits inside the enabled processes, so an idle line costs no simulation time.
    always_comb begin
      if (group == 0) begin
        carry = replay_p2_q.word.prompt;
      end else if (replay_p2_q.ctrl.first) begin
        carry = snapshot_q[Low-1];
      end else begin
        carry = line_q[Low-1];
      end
    end

    assign snapshot_en = replay_p2_q.ctrl.valid && replay_p2_q.ctrl.last
        && replay_p2_q.ctrl.final_pass;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_q <= '0;
      end else if (replay_p2_q.ctrl.valid) begin
        slice_q <= advance_slice(replay_p2_q.ctrl.first ? snapshot_slice_q : slice_q, carry,
                                 replay_p2_q.word.step);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snapshot_slice_q <= '0;
      end else if (snapshot_en) begin
        snapshot_slice_q <= advance_slice(replay_p2_q.ctrl.first ? snapshot_slice_q : slice_q,
                                          carry, replay_p2_q.word.step);
      end
    end

    assign line_q[Low+:LineSlice]     = slice_q;
    assign snapshot_q[Low+:LineSlice] = snapshot_slice_q;

    // FANOUT LEVEL 2
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        replay_p3_q <= '0;
      end else if (replay_p2_q.ctrl.valid || replay_p3_q.ctrl.valid) begin
        replay_p3_q <= replay_p2_q;
      end
    end

    // TAP MULTIPLEXERS AND FANOUT LEVEL 3
    // Correlator j reads tap 16j + s, which lies inside the slice of its own group.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        replay_p4_q <= '0;
      end else if (replay_p3_q.ctrl.valid || replay_p4_q.ctrl.valid) begin
        replay_p4_q <= replay_p3_q;
      end
    end

    for (genvar member = 0; member < GroupSize; member++) begin : g_member
      logic [AcqWays-1:0] taps;

      assign taps = slice_q[member*AcqWays+:AcqWays];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          code_q[member] <= 1'b0;
        end else if (replay_p3_q.ctrl.valid && replay_p3_q.ctrl.tag.active) begin
          code_q[member] <= taps[replay_p3_q.ctrl.pass];
        end
      end
    end

    assign line_corr_replay_p4[group] = replay_p4_q;
    assign line_corr_code_p4[group*GroupSize+:GroupSize] = code_q;
  end

endmodule
