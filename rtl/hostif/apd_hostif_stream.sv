// Soft-symbol FIFO and AXI4-Stream master.
module apd_hostif_stream
  import apd_pkg::*;
  import apd_hostif_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  symbol_t                        symsync_hostif_symbol,
    input  rx_state_e                      supervisor_hostif_state,
    input  logic                           control_stream_flush,
    input  logic                           control_stream_open,      // chain out of reset
    // AXI4-STREAM
    output logic                           axis_tvalid,
    input  logic                           axis_tready,
    output logic      [ AxisDataWidth-1:0] axis_tdata,
    // STATUS
    output logic                           stream_control_push,
    output logic                           stream_control_overflow,
    output logic      [FifoCountWidth-1:0] stream_control_level,
    output logic                           stream_control_offered
);

  logic signed [     SoftWidth-1:0] fifo_q      [FifoDepth];
  logic        [  FifoPtrWidth-1:0] write_ptr_q;
  logic        [  FifoPtrWidth-1:0] read_ptr_q;
  logic        [FifoCountWidth-1:0] count_q;
  logic        [  FifoPtrWidth-1:0] read_ptr_d;
  logic        [  FifoPtrWidth-1:0] write_ptr_d;
  logic        [FifoCountWidth-1:0] count_d;
  logic                             valid_q;
  logic                             arrive;
  logic                             push;
  logic                             pop;
  logic                             full;
  logic signed [     SoftWidth-1:0] head;

  // INPUT GATE
  assign arrive = symsync_hostif_symbol.valid & control_stream_open
                & (supervisor_hostif_state == RxDataValid);
  assign full = count_q == FifoCountWidth'(FifoDepth);
  assign pop = valid_q & axis_tready;

  // A full FIFO still takes a symbol in a cycle where the head leaves.
  assign push = arrive & (~full | pop);
  assign stream_control_push = push;
  assign stream_control_overflow = arrive & full & ~pop;

  // STORAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < FifoDepth; entry++) begin
        fifo_q[entry] <= '0;
      end
    end else if (push) begin
      fifo_q[write_ptr_q] <= symsync_hostif_symbol.value;
    end
  end

  // POINTERS
  // A flush keeps the beat on offer, so tvalid and tdata hold until tready as the protocol asks.
  always_comb begin
    read_ptr_d  = read_ptr_q + FifoPtrWidth'(pop);
    write_ptr_d = write_ptr_q + FifoPtrWidth'(push);
    count_d     = count_q + FifoCountWidth'(push) - FifoCountWidth'(pop);
    if (control_stream_flush) begin
      if (valid_q & ~pop) begin
        count_d     = FifoCountWidth'(1);
        write_ptr_d = read_ptr_q + 1'b1;
      end else begin
        count_d     = '0;
        write_ptr_d = read_ptr_d;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      valid_q     <= 1'b0;
    end else if (push | pop | control_stream_flush) begin
      read_ptr_q  <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      count_q     <= count_d;
      valid_q     <= count_d != '0;
    end
  end

  // OUTPUT
  assign axis_tvalid            = valid_q;
  assign head                   = fifo_q[read_ptr_q];
  assign axis_tdata             = {{(AxisDataWidth - SoftWidth) {head[SoftWidth-1]}}, head};

  assign stream_control_level   = count_q;
  assign stream_control_offered = valid_q;

endmodule
