// Sequential base-2 logarithm by repeated squaring of the normalized mantissa.
module apd_supervisor_log2 #(
    parameter int unsigned FracBits = 12
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  telemetry_log2_start,
    input  logic [          31:0] telemetry_log2_value,  // must be nonzero
    output logic                  log2_telemetry_done,   // pulse
    output logic [5+FracBits-1:0] log2_telemetry_result  // unsigned Q5.FracBits
);

  localparam int unsigned CountWidth = $clog2(FracBits + 1);

  typedef enum logic [1:0] {
    Log2Idle,
    Log2Normalize,
    Log2Square
  } log2_state_e;

  log2_state_e                  state_q;
  logic        [          31:0] value_q;
  logic        [           4:0] exponent_q;
  logic        [          15:0] mantissa_q;  // Q1.15, 1 <= m < 2
  logic        [  FracBits-1:0] fraction_q;
  logic        [CountWidth-1:0] count_q;
  logic                         done_q;

  logic        [           4:0] leading_one;
  logic        [          31:0] normalized;
  logic        [          31:0] square;  // Q2.30

  // LEADING ONE
  always_comb begin
    leading_one = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (value_q[bit_index]) begin
        leading_one = 5'(bit_index);
      end
    end
  end

  assign normalized = value_q << (5'd31 - leading_one);
  assign square     = 32'(mantissa_q) * 32'(mantissa_q);

  // Bits below the 16-bit mantissa are truncated
  logic unused_low_bits;
  assign unused_low_bits = ^{normalized[15:0], square[14:0]};

  // ITERATION
  // Each squaring doubles the logarithm of the mantissa, so a square of 2 or more yields a 1 bit
  // and is halved back into range.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= Log2Idle;
      value_q    <= '0;
      exponent_q <= '0;
      mantissa_q <= '0;
      fraction_q <= '0;
      count_q    <= '0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        Log2Idle: begin
          if (telemetry_log2_start) begin
            value_q <= telemetry_log2_value;
            state_q <= Log2Normalize;
          end
        end

        Log2Normalize: begin
          exponent_q <= leading_one;
          mantissa_q <= normalized[31:16];
          fraction_q <= '0;
          count_q    <= CountWidth'(FracBits);
          state_q    <= Log2Square;
        end

        Log2Square: begin
          if (square[31]) begin
            mantissa_q <= square[31:16];
          end else begin
            mantissa_q <= square[30:15];
          end
          fraction_q <= {fraction_q[FracBits-2:0], square[31]};
          count_q    <= count_q - 1'b1;
          if (count_q == CountWidth'(1)) begin
            done_q  <= 1'b1;
            state_q <= Log2Idle;
          end
        end

        default: state_q <= Log2Idle;
      endcase
    end
  end

  assign log2_telemetry_done   = done_q;
  assign log2_telemetry_result = {exponent_q, fraction_q};

endmodule
