// Local widths and bundles of the acquisition engine.
package apd_acq_pkg;

  import apd_pkg::*;

  // SAMPLE PATH
  localparam int unsigned SampleWidth = 4;
  localparam int SampleMax = 7;
  localparam int unsigned SegAddrWidth = $clog2(SegLenMax);
  localparam int unsigned InputShiftWidth = 4;
  localparam int unsigned EnergyShiftWidth = 5;

  // CORRELATORS
  localparam int unsigned Groups = 16;  // correlator groups, energy lanes, cell register files
  localparam int unsigned GroupSize = AcqCorrelators / Groups;
  localparam int unsigned PassWidth = $clog2(AcqWays);
  localparam int unsigned MemberWidth = $clog2(GroupSize);
  localparam int unsigned GroupWidth = $clog2(Groups);
  localparam int unsigned LineLength = AcqHypotheses;
  localparam int unsigned LineSlice = LineLength / Groups;
  localparam int unsigned CohWidth = 10;
  localparam int CohMax = 511;
  localparam int unsigned PowerWidth = 19;

  // CELLS
  localparam int unsigned CellRows = 128;
  localparam int unsigned RowWidth = $clog2(CellRows);
  localparam int unsigned CellWidth = AcqEnergyWidth;
  localparam int unsigned RfWidth = 2 * CellWidth;
  localparam int unsigned LaneSumWidth = CellWidth + 8;
  localparam int unsigned SumWidth = CellWidth + AcqHypWidth;
  localparam int unsigned LaneCountWidth = 9;
  localparam int unsigned CountWidth = AcqHypWidth + 1;
  localparam int unsigned VerifyWindow = 2;  // half-chips either side of the centre

  // CONTROL
  localparam int unsigned DwellIdWidth = 2;
  localparam int unsigned BlockSlew = 4096;
  localparam int unsigned HoldinPieceMax = 48;

  typedef struct packed {
    logic signed [SampleWidth-1:0] re;
    logic signed [SampleWidth-1:0] im;
  } acq_sample_t;

  // Segment buffer word
  typedef struct packed {
    acq_sample_t sample;
    logic                prompt;
    logic                step;
  } seg_word_t;

  // Operation of one segment, fixed at its first sample
  typedef struct packed {
    logic                        active;        // part of a dwell
    logic                        load;          // first segment, writes instead of adding
    logic                        last;          // last segment, evaluated
    logic                        verify;        // maximum taken inside the verify window
    logic [DwellIdWidth-1:0]     dwell_id;
    logic [EnergyShiftWidth-1:0] energy_shift;
  } seg_tag_t;

  // Offer from control for a segment that starts in this cycle
  typedef struct packed {
    seg_tag_t                   tag;
    logic [SegLenWidth-1:0]     seg_len;
    logic [InputShiftWidth-1:0] input_shift;
  } seg_offer_t;

  // Replay control of one sample, travels beside the segment word
  typedef struct packed {
    logic                 valid;
    logic                 first;       // first sample of a pass
    logic                 last;        // last sample of a pass
    logic                 final_pass;  // the pass refreshes the snapshot
    logic [PassWidth-1:0] pass;
    seg_tag_t             tag;
  } replay_ctrl_t;

  // Sample and controls broadcast to one correlator group
  typedef struct packed {
    replay_ctrl_t ctrl;
    seg_word_t    word;
  } replay_t;

  typedef struct packed {
    logic signed [CohWidth-1:0] re;
    logic signed [CohWidth-1:0] im;
  } coh_t;

  // Drain request of one lane at the end of a pass
  typedef struct packed {
    logic                 valid;
    logic [PassWidth-1:0] pass;
    seg_tag_t             tag;
  } drain_t;

  // Per-lane evaluation result
  typedef struct packed {
    logic                      found;
    logic [CellWidth-1:0]      peak;
    logic [AcqHypWidth-1:0]    index;
    logic [LaneSumWidth-1:0]   energy_sum;
    logic [LaneCountWidth-1:0] crossings;
  } lane_result_t;

  // Dwell result after the lane reduction
  typedef struct packed {
    logic                    valid;
    logic [DwellIdWidth-1:0] dwell_id;
    logic                    found;
    logic [CellWidth-1:0]    peak;
    logic [AcqHypWidth-1:0]  index;
    logic [SumWidth-1:0]     energy_sum;
    logic [CountWidth-1:0]   crossings;
  } dwell_result_t;

  // Symmetric requantization with round half up
  function automatic logic signed [SampleWidth-1:0] requantize(
      input logic signed [PromptWidth-1:0] value, input logic [InputShiftWidth-1:0] shift);
    logic signed [PromptWidth+1:0] wide;
    logic signed [PromptWidth+1:0] half;
    logic signed [PromptWidth+1:0] rounded;
    wide = (PromptWidth + 2)'(value);
    half = (shift == 0) ? '0 : ((PromptWidth + 2)'(1) <<< (shift - 1));
    rounded = (wide + half) >>> shift;
    if (rounded > (PromptWidth + 2)'(SampleMax)) return SampleWidth'(SampleMax);
    if (rounded < -(PromptWidth + 2)'(SampleMax)) return SampleWidth'(-SampleMax);
    return rounded[SampleWidth-1:0];
  endfunction

  function automatic logic [CellWidth-1:0] add_saturate(input logic [CellWidth-1:0] value,
                                                        input logic [PowerWidth-1:0] energy);
    logic [CellWidth:0] total;
    total = {1'b0, value} + (CellWidth + 1)'(energy);
    return total[CellWidth] ? '1 : total[CellWidth-1:0];
  endfunction

  // Square of a coherent part, at most 511^2
  function automatic logic [PowerWidth-2:0] square(input logic signed [CohWidth-1:0] value);
    logic [CohWidth-1:0] magnitude;
    magnitude = value[CohWidth-1] ? CohWidth'(-value) : CohWidth'(value);
    return (PowerWidth - 1)'(magnitude) * (PowerWidth - 1)'(magnitude);
  endfunction

  // Rounded right shift of a segment power
  function automatic logic [PowerWidth-1:0] scale_power(input logic [PowerWidth-2:0] square_re,
                                                        input logic [PowerWidth-2:0] square_im,
                                                        input logic [EnergyShiftWidth-1:0] shift);
    logic [PowerWidth+1:0] total;
    logic [PowerWidth+1:0] half;
    half  = (shift == 0) ? '0 : ((PowerWidth + 2)'(1) << (shift - 1));
    total = (PowerWidth + 2)'(square_re) + (PowerWidth + 2)'(square_im) + half;
    return PowerWidth'(total >> shift);
  endfunction

  // Coherent accumulation, saturating at +-CohMax
  function automatic logic signed [CohWidth-1:0] accumulate(
      input logic signed [CohWidth-1:0] sum, input logic signed [SampleWidth-1:0] value,
      input logic negate, input logic restart);
    logic signed [CohWidth:0] total;
    logic signed [CohWidth:0] term;
    term  = negate ? -(CohWidth + 1)'(value) : (CohWidth + 1)'(value);
    total = restart ? term : (CohWidth + 1)'(sum) + term;
    if (total > (CohWidth + 1)'(CohMax)) return CohWidth'(CohMax);
    if (total < -(CohWidth + 1)'(CohMax)) return CohWidth'(-CohMax);
    return total[CohWidth-1:0];
  endfunction

endpackage
