// Segment collection into the ping-pong buffer and the 16-pass replay sequencer.
module apd_acq_segment
  import apd_pkg::*;
  import apd_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // The early and late chips, shaped replica and epoch are for the tracking units
    /* verilator lint_off UNUSEDSIGNAL */
    input replica_t codegen_acq_replica,
    /* verilator lint_on UNUSEDSIGNAL */
    input seg_offer_t ctrl_segment_offer,
    input logic ctrl_segment_abort,  // voids the segments in collection and replay
    output logic segment_ctrl_start,  // a segment takes the offer in this cycle
    output logic segment_ctrl_step,  // a stored sample stepped the code
    output logic [HalfChipWidth-1:0] segment_ctrl_phase,
    output replay_ctrl_t segment_line_ctrl_p1,
    output seg_word_t segment_line_word_p1
);

  // INPUT REGISTER
  typedef struct packed {
    logic                     valid;
    logic                     slewing;
    bb_cplx_t sample;
    logic                     prompt;
    logic                     step;
    logic [HalfChipWidth-1:0] phase;
  } input_t;

  input_t replica_q;
  input_t replica_d;

  always_comb begin
    replica_d.valid   = codegen_acq_replica.valid;
    replica_d.slewing = codegen_acq_replica.slewing;
    replica_d.sample  = codegen_acq_replica.sample;
    replica_d.prompt  = codegen_acq_replica.prompt;
    replica_d.step    = codegen_acq_replica.step;
    replica_d.phase   = codegen_acq_replica.phase;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replica_q <= '0;
    end else if (replica_d.valid || replica_q.valid) begin
      replica_q <= replica_d;
    end
  end

  // COLLECTION
  logic                            store;
  logic                            store_first;
  logic                            store_last;
  logic      [   SegAddrWidth-1:0] write_index_q;
  logic                            write_bank_q;
  logic      [    SegLenWidth-1:0] collect_len_q;
  logic      [InputShiftWidth-1:0] collect_shift_q;
  seg_tag_t                        collect_tag_q;
  logic      [    SegLenWidth-1:0] store_len;
  logic      [InputShiftWidth-1:0] store_shift;
  seg_word_t                       store_word;

  assign store              = replica_q.valid && !replica_q.slewing;
  assign store_first        = (write_index_q == '0);
  assign store_len          = store_first ? ctrl_segment_offer.seg_len : collect_len_q;
  assign store_shift        = store_first ? ctrl_segment_offer.input_shift : collect_shift_q;
  assign store_last         = (SegLenWidth'(write_index_q) == store_len - 1'b1);

  assign segment_ctrl_start = store && store_first;
  assign segment_ctrl_step  = store && replica_q.step;
  assign segment_ctrl_phase = replica_q.phase;

  always_comb begin
    store_word.sample.re = requantize(PromptWidth'(replica_q.sample.re), store_shift);
    store_word.sample.im = requantize(PromptWidth'(replica_q.sample.im), store_shift);
    store_word.prompt    = replica_q.prompt;
    store_word.step      = replica_q.step;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q   <= '0;
      write_bank_q    <= 1'b0;
      collect_len_q   <= SegLenWidth'(SegLenMin);
      collect_shift_q <= '0;
    end else if (store) begin
      write_index_q <= store_last ? '0 : write_index_q + 1'b1;
      if (store_last) begin
        write_bank_q <= !write_bank_q;
      end
      if (store_first) begin
        collect_len_q   <= ctrl_segment_offer.seg_len;
        collect_shift_q <= ctrl_segment_offer.input_shift;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_tag_q <= '0;
    end else if (store && store_first) begin
      collect_tag_q <= ctrl_segment_offer.tag;
      if (ctrl_segment_abort) begin
        collect_tag_q.active <= 1'b0;
      end
    end else if (ctrl_segment_abort) begin
      collect_tag_q.active <= 1'b0;
    end
  end

  // PENDING SEGMENT
  logic                       pending_q;
  logic                       pending_bank_q;
  logic     [SegLenWidth-1:0] pending_len_q;
  seg_tag_t                   pending_tag_q;
  logic                       complete;
  seg_tag_t                   complete_tag;
  logic                       replay_start;

  assign complete = store && store_last;

  always_comb begin
    complete_tag = store_first ? ctrl_segment_offer.tag : collect_tag_q;
    if (ctrl_segment_abort) begin
      complete_tag.active = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (complete || replay_start) begin
      pending_q <= complete;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_bank_q <= 1'b0;
      pending_len_q  <= SegLenWidth'(SegLenMin);
      pending_tag_q  <= '0;
    end else if (complete) begin
      pending_bank_q <= write_bank_q;
      pending_len_q  <= store_len;
      pending_tag_q  <= complete_tag;
    end else if (ctrl_segment_abort) begin
      pending_tag_q.active <= 1'b0;
    end
  end

  // REPLAY SEQUENCER
  logic                        replay_active_q;
  logic                        replay_bank_q;
  logic     [ SegLenWidth-1:0] replay_len_q;
  seg_tag_t                    replay_tag_q;
  logic     [   PassWidth-1:0] replay_pass_q;
  logic     [SegAddrWidth-1:0] replay_index_q;
  logic                        replay_pass_end;
  logic                        replay_final;
  logic                        replay_end;

  assign replay_pass_end = (SegLenWidth'(replay_index_q) == replay_len_q - 1'b1);
  assign replay_final = !replay_tag_q.active || (replay_pass_q == PassWidth'(AcqWays - 1));
  assign replay_end = replay_active_q && replay_pass_end && replay_final;
  assign replay_start = pending_q && (!replay_active_q || replay_end);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_active_q <= 1'b0;
      replay_bank_q   <= 1'b0;
      replay_len_q    <= SegLenWidth'(SegLenMin);
      replay_pass_q   <= '0;
      replay_index_q  <= '0;
    end else if (replay_start) begin
      replay_active_q <= 1'b1;
      replay_bank_q   <= pending_bank_q;
      replay_len_q    <= pending_len_q;
      replay_pass_q   <= '0;
      replay_index_q  <= '0;
    end else if (replay_active_q) begin
      if (replay_end) begin
        replay_active_q <= 1'b0;
      end
      replay_index_q <= replay_pass_end ? '0 : replay_index_q + 1'b1;
      if (replay_pass_end) begin
        replay_pass_q <= replay_pass_q + 1'b1;
      end
    end
  end

  // An abort voids the rest of the segment in replay, so its current pass becomes the final one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_tag_q <= '0;
    end else if (replay_start) begin
      replay_tag_q <= pending_tag_q;
      if (ctrl_segment_abort) begin
        replay_tag_q.active <= 1'b0;
      end
    end else if (ctrl_segment_abort) begin
      replay_tag_q.active <= 1'b0;
    end
  end

  // SEGMENT BUFFER
  // Odd passes read the segment backwards, which lets the code line step back instead of
  // reloading. Each bank is one single-port macro, so a bank is never read while it is written.
  logic      [             1:0] bank_en;
  logic      [             1:0] bank_we;
  logic      [SegAddrWidth-1:0] bank_addr      [2];
  seg_word_t                    bank_rdata     [2];
  logic      [SegAddrWidth-1:0] replay_back;
  logic      [SegAddrWidth-1:0] replay_address;

  assign replay_back    = SegAddrWidth'(replay_len_q - 1'b1) - replay_index_q;
  assign replay_address = replay_pass_q[0] ? replay_back : replay_index_q;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_we[bank]   = store && (write_bank_q == 1'(bank));
    assign bank_en[bank]   = bank_we[bank] || (replay_active_q && (replay_bank_q == 1'(bank)));
    assign bank_addr[bank] = bank_we[bank] ? write_index_q : replay_address;

    apd_ram_1p #(
        .Depth(SegLenMax),
        .Width($bits(seg_word_t))
    ) u_buffer (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(store_word),
        .rdata(bank_rdata[bank])
    );
  end

  // REPLAY OUTPUT
  replay_ctrl_t replay_ctrl_p1_q;
  logic         replay_bank_p1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_ctrl_p1_q <= '0;
      replay_bank_p1_q <= 1'b0;
    end else if (replay_active_q || replay_ctrl_p1_q.valid) begin
      replay_ctrl_p1_q.valid      <= replay_active_q;
      replay_ctrl_p1_q.first      <= (replay_index_q == '0);
      replay_ctrl_p1_q.last       <= replay_pass_end;
      replay_ctrl_p1_q.final_pass <= replay_final;
      replay_ctrl_p1_q.pass       <= replay_pass_q;
      replay_ctrl_p1_q.tag        <= replay_tag_q;
      replay_bank_p1_q            <= replay_bank_q;
      if (ctrl_segment_abort) begin
        replay_ctrl_p1_q.tag.active <= 1'b0;
      end
    end
  end

  assign segment_line_ctrl_p1 = replay_ctrl_p1_q;
  assign segment_line_word_p1 = bank_rdata[replay_bank_p1_q];

endmodule
