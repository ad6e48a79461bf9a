// APB, stream, FIFO and interrupt assertions on the host interface.
module apd_hostif_checker
  import apd_pkg::*;
  import apd_hostif_pkg::cfg_set_t;
  import apd_hostif_pkg::RegIrqStatus;
  import apd_hostif_pkg::RegIrqEnable;
  import apd_hostif_pkg::RegCtrl;
  import apd_hostif_pkg::CtrlEnable;
  import apd_hostif_pkg::CtrlSoftReset;
  import apd_hostif_map_pkg::StructuralMask;
#(
    parameter int unsigned FifoDepth = 16,
    parameter int unsigned FifoCountWidth = $clog2(FifoDepth) + 1,
    parameter int unsigned IrqCauses = 11
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           chain_rst_n,
    // APB4
    input logic      [  ApbAddrWidth-1:0] apb_paddr,
    input logic                           apb_psel,
    input logic                           apb_penable,
    input logic                           apb_pwrite,
    input logic      [  ApbDataWidth-1:0] apb_pwdata,
    input logic      [  ApbStrbWidth-1:0] apb_pstrb,
    input logic                           apb_pready,
    input logic                           apb_pslverr,
    // STREAM
    input logic                           axis_tvalid,
    input logic                           axis_tready,
    input logic      [ AxisDataWidth-1:0] axis_tdata,
    // INTERNALS
    input logic                           fifo_push,
    input logic                           fifo_pop,
    input logic                           fifo_flush,
    input logic      [FifoCountWidth-1:0] fifo_count,
    input logic      [     IrqCauses-1:0] irq_status,
    input logic      [     IrqCauses-1:0] irq_enable,
    input logic                           irq,
    input logic      [     IrqCauses-1:0] cause_new,
    // REGISTER WRITES AND EVENTS
    input logic                           regs_write,
    input logic      [  ApbAddrWidth-1:0] regs_addr,
    input logic      [  ApbDataWidth-1:0] regs_bits,
    input logic      [  ApbDataWidth-1:0] regs_merged,
    input logic                           overflow,
    input logic                           count_clear,
    input logic                           snapshot_write,
    input logic                           tick_rise,
    // APPLY
    input logic                           apply,
    input logic                           apply_error,
    input rx_state_e                      state,
    input cfg_set_t                       shadow,
    input cfg_set_t                       active
);

  // APB PROTOCOL
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  // Master obligations, checked so that a broken bench shows up here and not as a design fault
  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable);

  // Write data and strobes only matter in writes
  logic [ApbAddrWidth+ApbDataWidth+ApbStrbWidth:0] request;
  logic                                            setup_or_wait;
  logic                                            stalled;

  assign request = {apb_paddr, apb_pwrite, apb_pwrite ? {apb_pwdata, apb_pstrb} : '0};
  assign setup_or_wait = apb_psel && !(apb_penable && apb_pready);
  assign stalled = axis_tvalid && !axis_tready;

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup_or_wait |=> $stable(request));

  // AXI4-STREAM
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> axis_tvalid);

  a_tdata_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(axis_tdata));

  // No new beat appears while the chain is held
  a_no_new_beat_in_chain_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    !axis_tvalid && !chain_rst_n |=> !axis_tvalid);

  // The sign extension of the 6-bit soft value
  a_tdata_sign_extended :
  assert property (@(posedge clk) disable iff (!rst_n)
    axis_tvalid |-> (axis_tdata[7:6] == {2{axis_tdata[5]}}));

  // Outputs in reset, from the second clock edge of the reset on, since a reset that starts at
  // time zero has no falling edge to act on before the first clock
  a_no_tvalid_in_reset :
  assert property (@(posedge clk) !rst_n && !$past(rst_n) |-> !axis_tvalid);

  a_no_pready_in_reset :
  assert property (@(posedge clk) !rst_n && !$past(rst_n) |-> !apb_pready);

  a_no_irq_in_reset :
  assert property (@(posedge clk) !rst_n && !$past(rst_n) |-> !irq);

  // FIFO
  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count != '0);

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push && !fifo_pop |-> fifo_count < FifoCountWidth'(FifoDepth));

  a_fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= FifoCountWidth'(FifoDepth));

  // The level follows pushes and pops, except across a flush
  logic [FifoCountWidth-1:0] fifo_count_next;
  logic [FifoCountWidth-1:0] fifo_count_expect_q;
  logic                      fifo_count_known_q;

  assign fifo_count_next = fifo_count + FifoCountWidth'(fifo_push) - FifoCountWidth'(fifo_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_expect_q <= '0;
      fifo_count_known_q  <= 1'b0;
    end else begin
      fifo_count_expect_q <= fifo_count_next;
      fifo_count_known_q  <= !fifo_flush;
    end
  end

  a_fifo_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_count_known_q |-> fifo_count == fifo_count_expect_q);

  a_valid_means_data :
  assert property (@(posedge clk) disable iff (!rst_n) axis_tvalid == (fifo_count != '0));

  // INTERRUPT
  a_irq_is_enabled_or :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable));

  // APPLY
  cfg_set_t  shadow_prev_q;
  cfg_set_t  active_prev_q;
  rx_state_e state_prev_q;
  logic      apply_prev_q;
  logic      apply_error_prev_q;
  logic      past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_prev_q      <= '0;
      active_prev_q      <= '0;
      state_prev_q       <= RxIdle;
      apply_prev_q       <= 1'b0;
      apply_error_prev_q <= 1'b0;
      past_valid_q       <= 1'b0;
    end else begin
      shadow_prev_q      <= shadow;
      active_prev_q      <= active;
      state_prev_q       <= state;
      apply_prev_q       <= apply;
      apply_error_prev_q <= apply_error;
      past_valid_q       <= 1'b1;
    end
  end

  a_error_only_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n) apply_error |-> apply);

  a_active_changes_only_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && (active != active_prev_q) |-> apply_prev_q && !apply_error_prev_q);

  a_apply_copies_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
    apply_prev_q && !apply_error_prev_q |-> active == shadow_prev_q);

  // Structural fields change only through an apply in IDLE
  a_structural_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && (((active ^ active_prev_q) & StructuralMask) != '0) |->
      state_prev_q == RxIdle);

  // COVER
  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) axis_tvalid && !axis_tready);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_count == FifoCountWidth'(FifoDepth));

  c_flush_with_beat :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_flush && axis_tvalid);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) overflow);

  c_full_push_and_pop :
  cover property (@(posedge clk) disable iff (!rst_n)
    (fifo_count == FifoCountWidth'(FifoDepth)) && fifo_push && fifo_pop);

  c_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && !apb_pready);

  c_access_in_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pready && !chain_rst_n);

  c_slave_error :
  cover property (@(posedge clk) disable iff (!rst_n) apb_pslverr);

  c_apply_refused :
  cover property (@(posedge clk) disable iff (!rst_n) apply_error);

  c_structural_apply_in_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
    apply && !apply_error && (state == RxIdle) && (((shadow ^ active) & StructuralMask) != '0));

  c_runtime_apply_outside_idle :
  cover property (@(posedge clk) disable iff (!rst_n) apply && !apply_error && (state != RxIdle));

  c_clear_with_new_cause :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_write && (regs_addr == RegIrqStatus) && ((regs_bits[IrqCauses-1:0] & cause_new) != '0));

  c_enable_write_with_new_cause :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_write && (regs_addr == RegIrqEnable) && (cause_new != '0));

  c_count_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) count_clear && (fifo_push || overflow));

  c_snapshot_with_tick :
  cover property (@(posedge clk) disable iff (!rst_n) snapshot_write && tick_rise);

  c_disable_with_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
    regs_write && (regs_addr == RegCtrl) && regs_bits[CtrlSoftReset] && !regs_merged[CtrlEnable]);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

endmodule

bind apd_hostif apd_hostif_checker #(
    .FifoDepth(apd_hostif_pkg::FifoDepth),
    .IrqCauses(apd_hostif_pkg::IrqCauses)
) u_apd_hostif_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .chain_rst_n   (chain_rst_n),
    .apb_paddr     (apb_paddr),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_pwdata    (apb_pwdata),
    .apb_pstrb     (apb_pstrb),
    .apb_pready    (apb_pready),
    .apb_pslverr   (apb_pslverr),
    .axis_tvalid   (axis_tvalid),
    .axis_tready   (axis_tready),
    .axis_tdata    (axis_tdata),
    .fifo_push     (u_stream.push),
    .fifo_pop      (u_stream.pop),
    .fifo_flush    (u_stream.control_stream_flush),
    .fifo_count    (u_stream.count_q),
    .irq_status    (u_control.irq_status_q),
    .irq_enable    (u_control.irq_enable_q),
    .irq           (irq),
    .cause_new     (u_control.cause_new),
    .regs_write    (u_control.apb_regs_write),
    .regs_addr     (u_control.apb_regs_addr),
    .regs_bits     (u_control.apb_regs_bits),
    .regs_merged   (u_control.apb_regs_merged),
    .overflow      (u_stream.stream_control_overflow),
    .count_clear   (u_control.count_clear),
    .snapshot_write(u_control.snapshot_write),
    .tick_rise     (u_control.tick_rise),
    .apply         (apb_config_apply),
    .apply_error   (config_irq_apply_error),
    .state         (supervisor_hostif_status.state),
    .shadow        (u_config.shadow_q),
    .active        (u_config.active_q)
);
