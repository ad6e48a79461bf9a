// Local types and constants of the code generator.
package apd_codegen_pkg;

  import apd_pkg::*;

  localparam int unsigned RestartHalfChip = 2;
  localparam int unsigned PhaseFracBits = 10;  // NCO phase bits used for shaping
  localparam int unsigned HalfChipLenWidth = 16;  // samples per half-chip, 2^-10 units
  localparam int unsigned DistanceWidth = HalfChipLenWidth + PhaseFracBits + 1;
  localparam int unsigned OffsetSumWidth = CodeOffsetWidth + 2;
  localparam int unsigned CoastFracBits = 20;  // coast rate mean, weight floor 2^-20 (50 ms)

  // Prompt chip and its neighbours, chip bit 1 means -1
  typedef struct packed {
    logic prior;  // half-chip h-2, chip k-1
    logic late;  // half-chip h-1
    logic prompt;  // half-chip h
    logic early;  // half-chip h+1
    logic following;  // half-chip h+2, chip k+1
  } chip_window_t;

  // Distances to the prompt chip edges for both parities of h, 2^-20 sample
  typedef struct packed {
    logic [DistanceWidth-1:0] start_even;
    logic [DistanceWidth-1:0] end_even;
    logic [DistanceWidth-1:0] start_odd;
    logic [DistanceWidth-1:0] end_odd;
  } edge_distance_t;

endpackage
