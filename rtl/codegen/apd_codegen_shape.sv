// Shaped prompt value from the chip-edge table.
module apd_codegen_shape
  import apd_pkg::*;
  import apd_codegen_pkg::*;
  import apd_codegen_shape_pkg::*;
(
    input  logic                             chips_shape_odd,        // h mod 2
    input  logic                             chips_shape_prior,
    input  logic                             chips_shape_prompt,
    input  logic                             chips_shape_following,
    input  edge_distance_t                   nco_shape_distance_q,
    output logic signed    [ShapedWidth-1:0] shape_output_value
);

  localparam int unsigned IndexWidth = $clog2(ShapeTableSize);
  localparam int unsigned IndexLsb = 16;
  localparam int unsigned SumWidth = 10;
  localparam logic signed [SumWidth-1:0] ValueMax = SumWidth'(127);

  logic        [DistanceWidth-1:0] to_start;
  logic        [DistanceWidth-1:0] to_end;
  logic                            start_near;
  logic                            end_near;
  logic signed [     SumWidth-1:0] start_error;
  logic signed [     SumWidth-1:0] end_error;
  logic signed [     SumWidth-1:0] magnitude;
  logic signed [     SumWidth-1:0] value;
  logic                            unused_fraction;

  assign to_start = chips_shape_odd ? nco_shape_distance_q.start_odd : nco_shape_distance_q.start_even;
  assign to_end = chips_shape_odd ? nco_shape_distance_q.end_odd : nco_shape_distance_q.end_even;

  assign unused_fraction = ^{to_start[IndexLsb-1:0], to_end[IndexLsb-1:0]};

  // TABLE LOOKUP
  assign start_near = (to_start[DistanceWidth-1:IndexLsb+IndexWidth] == '0)
                    & (chips_shape_prior != chips_shape_prompt);
  assign end_near   = (to_end[DistanceWidth-1:IndexLsb+IndexWidth] == '0)
                    & (chips_shape_following != chips_shape_prompt);

  assign start_error = start_near ? SumWidth'(ShapeEdgeTable[to_start[IndexLsb+:IndexWidth]]) : '0;
  assign end_error = end_near ? SumWidth'(ShapeEdgeTable[to_end[IndexLsb+:IndexWidth]]) : '0;

  // SIGN AND CLAMP
  assign magnitude = SumWidth'(ShapeChipAmplitude) + start_error + end_error;
  assign value = chips_shape_prompt ? -magnitude : magnitude;

  always_comb begin
    if (value > ValueMax) shape_output_value = ShapedWidth'(ValueMax);
    else if (value < -ValueMax) shape_output_value = ShapedWidth'(-ValueMax);
    else shape_output_value = ShapedWidth'(value);
  end

endmodule
