// Control, interrupt, counter and status registers of the host interface.
module apd_hostif_control
  import apd_pkg::*;
  import apd_hostif_pkg::*;
  import apd_hostif_map_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    chain_rst_n,
    // REGISTER ACCESS
    input  logic                                    apb_regs_write,
    input  logic               [  ApbAddrWidth-1:0] apb_regs_addr,
    input  logic               [      RegWidth-1:0] apb_regs_merged,
    input  logic               [      RegWidth-1:0] apb_regs_bits,
    output logic               [      RegWidth-1:0] control_apb_rdata,
    output logic                                    control_apb_mapped,
    output logic                                    control_apb_read_only,
    // CHAIN
    input  events_t                                 chain_hostif_events,
    input  supervisor_status_t                      supervisor_hostif_status,
    input  status_set_t                             chain_hostif_status,
    input  logic                                    tick_control_level,        // synchronized
    // EVENTS FROM THE HOST INTERFACE
    input  logic                                    config_irq_apply_error,
    input  logic                                    stream_control_push,
    input  logic                                    stream_control_overflow,
    input  logic               [FifoCountWidth-1:0] stream_control_level,
    input  logic                                    stream_control_offered,
    // OUTPUTS
    output logic                                    control_chain_enable,
    output logic                                    control_top_soft_reset,
    output logic                                    control_stream_flush,
    output logic                                    control_stream_open,
    output logic                                    irq
);

  localparam int unsigned SoftResetCountWidth = $clog2(SoftResetCycles);

  logic                                  ctrl_write;
  logic                                  chain_active_q;
  logic                                  chain_idle;
  logic                                  enable_q;
  logic                                  soft_reset_q;
  logic        [SoftResetCountWidth-1:0] soft_reset_count_q;
  logic                                  soft_reset_start;
  logic                                  snapshot_write;
  logic                                  count_clear;
  logic                                  tick_prev_q;
  logic                                  tick_rise;
  status_set_t                           snapshot_q;

  logic                                  detect_enable;
  logic                                  pn_lock_q;
  logic                                  carrier_lock_q;
  logic                                  symbol_lock_q;
  logic                                  data_valid_q;
  logic                                  notrans_q;
  logic                                  data_valid;
  logic        [          IrqCauses-1:0] cause_new;
  logic        [          IrqCauses-1:0] irq_status_d;
  logic        [          IrqCauses-1:0] irq_status_q;
  logic        [          IrqCauses-1:0] irq_enable_d;
  logic        [          IrqCauses-1:0] irq_enable_q;
  logic                                  irq_q;

  logic        [                   31:0] symbol_count_q;
  logic        [                   31:0] overflow_count_q;
  logic        [                   15:0] dropout_count_q;
  logic        [                   15:0] timeout_count_q;

  assign ctrl_write = apb_regs_write & (apb_regs_addr == RegCtrl);

  // Acquisition pulses other than the search wrap reach the supervisor only.
  logic unused_events;
  assign unused_events = ^{chain_hostif_events.acq_detect, chain_hostif_events.acq_verified,
                           chain_hostif_events.acq_verify_fail, chain_hostif_events.pn_miss};

  // CHAIN RESET STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_active_q <= 1'b0;
    end else begin
      chain_active_q <= chain_rst_n;
    end
  end

  assign chain_idle = soft_reset_q | ~chain_active_q;

  // CTRL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
    end else if (ctrl_write) begin
      enable_q <= apb_regs_merged[CtrlEnable];
    end
  end

  assign soft_reset_start = ctrl_write & apb_regs_bits[CtrlSoftReset] & ~chain_idle;
  assign snapshot_write   = ctrl_write & apb_regs_bits[CtrlSnapshot];
  assign count_clear      = ctrl_write & apb_regs_bits[CtrlCountClear];

  // SOFT RESET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_reset_q       <= 1'b0;
      soft_reset_count_q <= '0;
    end else if (soft_reset_start) begin
      soft_reset_q       <= 1'b1;
      soft_reset_count_q <= SoftResetCountWidth'(SoftResetCycles - 1);
    end else if (soft_reset_q) begin
      if (soft_reset_count_q == '0) begin
        soft_reset_q <= 1'b0;
      end else begin
        soft_reset_count_q <= soft_reset_count_q - 1'b1;
      end
    end
  end

  assign control_chain_enable   = enable_q;
  assign control_top_soft_reset = soft_reset_q;
  assign control_stream_flush   = soft_reset_q;
  assign control_stream_open    = ~chain_idle;

  // TICK AND SNAPSHOT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_prev_q <= 1'b0;
    end else begin
      tick_prev_q <= tick_control_level;
    end
  end

  assign tick_rise = tick_control_level & ~tick_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (tick_rise | snapshot_write) begin
      snapshot_q <= chain_hostif_status;
    end
  end

  // LOCK EDGES
  // Detection pauses while the chain is down, because lock changes caused by a soft reset are not
  // interrupt causes.
  assign data_valid    = supervisor_hostif_status.state == RxDataValid;
  assign detect_enable = ~chain_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_lock_q      <= 1'b0;
      carrier_lock_q <= 1'b0;
      symbol_lock_q  <= 1'b0;
      data_valid_q   <= 1'b0;
      notrans_q      <= 1'b0;
    end else begin
      pn_lock_q      <= chain_hostif_events.pn_lock;
      carrier_lock_q <= chain_hostif_events.carrier_lock;
      symbol_lock_q  <= chain_hostif_events.symbol_lock;
      data_valid_q   <= data_valid;
      notrans_q      <= supervisor_hostif_status.notrans_flag;
    end
  end

  // INTERRUPT
  always_comb begin
    cause_new = '0;
    cause_new[IrqPnLock] = detect_enable & (chain_hostif_events.pn_lock ^ pn_lock_q);
    cause_new[IrqCarrierLock] = detect_enable & (chain_hostif_events.carrier_lock ^ carrier_lock_q);
    cause_new[IrqSymbolLock] = detect_enable & (chain_hostif_events.symbol_lock ^ symbol_lock_q);
    cause_new[IrqDataValid] = detect_enable & (data_valid ^ data_valid_q);
    cause_new[IrqDropout] = detect_enable & supervisor_hostif_status.dropout;
    cause_new[IrqTimeout] = detect_enable & supervisor_hostif_status.timeout;
    cause_new[IrqNoTransition] = detect_enable & supervisor_hostif_status.notrans_flag & ~notrans_q;
    cause_new[IrqOverflow] = stream_control_overflow;
    cause_new[IrqApplyError] = config_irq_apply_error;
    cause_new[IrqSearchWrap] = detect_enable & chain_hostif_events.acq_search_wrap;
    cause_new[IrqTick] = tick_rise;
  end

  // A cause arriving in the cycle of its write-one-to-clear stays set.
  always_comb begin
    irq_status_d = irq_status_q;
    irq_enable_d = irq_enable_q;
    if (apb_regs_write & (apb_regs_addr == RegIrqStatus)) begin
      irq_status_d = irq_status_q & ~apb_regs_bits[IrqCauses-1:0];
    end
    if (apb_regs_write & (apb_regs_addr == RegIrqEnable)) begin
      irq_enable_d = apb_regs_merged[IrqCauses-1:0];
    end
    irq_status_d = irq_status_d | cause_new;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q;

  // COUNTERS
  // Counters saturate, and a clear wins over an event in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_count_q <= '0;
    end else if (count_clear) begin
      symbol_count_q <= '0;
    end else if (stream_control_push & ~&symbol_count_q) begin
      symbol_count_q <= symbol_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_count_q <= '0;
    end else if (count_clear) begin
      overflow_count_q <= '0;
    end else if (stream_control_overflow & ~&overflow_count_q) begin
      overflow_count_q <= overflow_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropout_count_q <= '0;
    end else if (count_clear) begin
      dropout_count_q <= '0;
    end else if (cause_new[IrqDropout] & ~&dropout_count_q) begin
      dropout_count_q <= dropout_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_count_q <= '0;
    end else if (count_clear) begin
      timeout_count_q <= '0;
    end else if (cause_new[IrqTimeout] & ~&timeout_count_q) begin
      timeout_count_q <= timeout_count_q + 1'b1;
    end
  end

  // READ
  always_comb begin
    control_apb_rdata     = '0;
    control_apb_mapped    = 1'b1;
    control_apb_read_only = 1'b1;
    unique case (apb_regs_addr)
      RegId:            control_apb_rdata = BlockId;
      RegCtrl: begin
        control_apb_read_only            = 1'b0;
        control_apb_rdata[CtrlEnable]    = enable_q;
        control_apb_rdata[CtrlSoftReset] = chain_idle;
      end
      RegIrqStatus: begin
        control_apb_read_only            = 1'b0;
        control_apb_rdata[IrqCauses-1:0] = irq_status_q;
      end
      RegIrqEnable: begin
        control_apb_read_only            = 1'b0;
        control_apb_rdata[IrqCauses-1:0] = irq_enable_q;
      end
      RegRxState: begin
        control_apb_rdata[3:0] = supervisor_hostif_status.state;
        control_apb_rdata[4]   = supervisor_hostif_status.notrans_flag;
        control_apb_rdata[8]   = chain_idle;
      end
      RegRxEvents: begin
        control_apb_rdata[0] = chain_hostif_events.agc_settled;
        control_apb_rdata[1] = chain_hostif_events.pn_lock;
        control_apb_rdata[2] = chain_hostif_events.code_settled;
        control_apb_rdata[3] = chain_hostif_events.timing_settled;
        control_apb_rdata[4] = chain_hostif_events.timing_no_transition;
        control_apb_rdata[5] = chain_hostif_events.carrier_prelock;
        control_apb_rdata[6] = chain_hostif_events.carrier_lock;
        control_apb_rdata[7] = chain_hostif_events.carrier_settled;
        control_apb_rdata[8] = chain_hostif_events.symbol_lock;
        control_apb_rdata[9] = chain_hostif_events.ambiguity_resolved;
      end
      RegFifoStatus: begin
        control_apb_rdata[FifoCountWidth-1:0] = stream_control_level;
        control_apb_rdata[8]                  = stream_control_offered;
      end
      RegSymbolCount:   control_apb_rdata = symbol_count_q;
      RegOverflowCount: control_apb_rdata = overflow_count_q;
      RegDropoutCount:  control_apb_rdata = {timeout_count_q, dropout_count_q};
      default: begin
        control_apb_mapped = status_mapped(apb_regs_addr);
        control_apb_rdata  = status_read(snapshot_q, apb_regs_addr);
      end
    endcase
  end

endmodule
