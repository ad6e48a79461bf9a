// Local widths, coefficients and types of the front end.
package apd_frontend_pkg;

  import apd_pkg::*;

  // NCO AND TABLE
  localparam int unsigned TablePhaseWidth = 12;
  localparam int unsigned TableAddrWidth = TablePhaseWidth - 2;
  localparam int unsigned TableMagWidth = 11;
  localparam int unsigned LoWidth = TableMagWidth + 1;

  // MIXER
  localparam int unsigned ProductWidth = AdcWidth + LoWidth;
  localparam int unsigned MixShift = 9;
  localparam int unsigned MixWidth = 14;

  // CIC
  localparam int unsigned CicOrder = 4;
  localparam int unsigned CicWidth = 22;
  localparam int unsigned CicShift = 7;

  // HALFBANDS
  localparam int unsigned HbWidth = 16;
  localparam int unsigned HbTaps = 15;
  localparam int unsigned HbPairs = 4;
  localparam int unsigned HbPairWidth = HbWidth + 1;
  localparam int unsigned HbCoefWidth = 12;
  localparam int unsigned HbProductWidth = HbPairWidth + HbCoefWidth;
  localparam int unsigned HbFracBits = 12;
  localparam int unsigned HbAccWidth = 30;
  localparam int unsigned HbSteps = 2 * HbPairs;
  localparam int unsigned HbStepWidth = $clog2(HbSteps);

  // DIGITAL GAIN AND AGC
  localparam int unsigned GainWidth = 16;
  localparam int unsigned GainFracBits = 12;
  localparam logic [GainWidth-1:0] GainUnity = 16'd4096;
  localparam logic [GainWidth-1:0] GainMin = 16'd256;
  localparam logic [GainWidth-1:0] GainMax = 16'd65535;
  localparam logic [GainWidth-1:0] VgaUpGain = 16'd4339;  // G at +0.5 dB
  localparam logic [GainWidth-1:0] VgaDownGain = 16'd3867;  // G at -0.5 dB
  localparam logic [VgaWidth-1:0] VgaResetWord = 8'd128;
  localparam int unsigned AgcWindowLog2 = 8;
  localparam int unsigned AgcMagWidth = BbWidth + 1;
  localparam int unsigned AgcSumWidth = AgcMagWidth + AgcWindowLog2;
  localparam int unsigned AgcErrorWidth = AgcLevelWidth + 2;
  localparam int unsigned AgcShiftWidth = 5;
  localparam int unsigned MultiplierWidth = AgcErrorWidth;
  localparam int unsigned GoodCountWidth = 16;

  // TYPES
  typedef struct packed {
    logic signed [LoWidth-1:0] cosine;
    logic signed [LoWidth-1:0] minus_sine;  // -sin, so both rails add
  } lo_t;

  typedef struct packed {
    logic signed [MixWidth-1:0] re;
    logic signed [MixWidth-1:0] im;
  } mix_cplx_t;

  typedef struct packed {
    logic signed [CicWidth-1:0] re;
    logic signed [CicWidth-1:0] im;
  } cic_cplx_t;

  typedef struct packed {
    logic signed [HbWidth-1:0] re;
    logic signed [HbWidth-1:0] im;
  } hb_cplx_t;

  typedef struct packed {
    logic             valid;
    hb_cplx_t sample;
  } hb_t;

  typedef struct packed {
    logic signed [HbPairWidth-1:0] re;
    logic signed [HbPairWidth-1:0] im;
  } hb_pair_t;

  // HALFBAND TAPS
  // Pair 0 is the pair next to the centre tap, pair 3 the outermost.
  function automatic logic signed [HbCoefWidth-1:0] hb_coef(input logic [1:0] pair);
    unique case (pair)
      2'd0: hb_coef = 12'sd1251;
      2'd1: hb_coef = -12'sd296;
      2'd2: hb_coef = 12'sd84;
      default: hb_coef = -12'sd15;
    endcase
  endfunction

endpackage
