// Local types and constants of the code tracking loop.
package apd_dll_pkg;

  import apd_pkg::*;

  localparam int unsigned CorrWidth = 24;  // coherent sums
  localparam int unsigned ReqWidth = 16;  // requantized sums before squaring
  localparam int unsigned PowerWidth = 40;  // noncoherent sums per half-symbol
  localparam int unsigned PieceLen = 48;  // samples per coherent piece before carrier lock
  localparam int unsigned PieceCountWidth = 6;
  localparam int unsigned DiscWidth = 16;  // discriminator, 2^-15 units
  localparam int unsigned IntegWidth = 48;  // integrator, 2^-60 half-chip per sample
  localparam int unsigned IntegFracBits = IntegWidth - CodeOffsetWidth;
  localparam int unsigned SumWidth = 52;  // loop filter adder
  localparam int unsigned DeltaWidth = DopplerWidth + 1;
  localparam int unsigned ProductWidth = DeltaWidth + AidRatioWidth;
  localparam int unsigned AidShift = 8;
  localparam int unsigned DopplerMeanShift = 8;  // Doppler word average over 256 updates
  localparam int unsigned DopplerSumWidth = DopplerWidth + DopplerMeanShift + 1;
  localparam int unsigned SmoothWidth = 23;  // smoothed discriminator, 2^-21 units
  localparam int unsigned SmoothShift = 6;
  localparam int unsigned HoldMargin = 2;  // narrowing starts after 4 slow-pole time constants
  localparam int unsigned HoldShiftMax = 20;
  localparam int unsigned WideShiftMax = 34;  // gain shifts of the wide start
  localparam int unsigned LadderWidth = 24;  // track updates since the hold ended
  localparam int unsigned GearWidth = 5;
  localparam int unsigned CloseDelay = 8;  // cycles from the hsym strobe to the close
  localparam int unsigned CommitDelay = 100;  // cycles from the hsym strobe to the outputs

  typedef struct packed {
    logic signed [CorrWidth-1:0] re;
    logic signed [CorrWidth-1:0] im;
  } corr_cplx_t;

  typedef struct packed {
    corr_cplx_t early;
    corr_cplx_t late;
  } corr_pair_t;

  typedef struct packed {
    logic [PowerWidth-1:0] early;
    logic [PowerWidth-1:0] late;
  } power_pair_t;

endpackage
