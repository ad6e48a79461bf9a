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
  localparam int unsigned MagWidth = CohWidth - 1;  // ones' complement magnitude, at most 448
  localparam int unsigned PowerWidth = 20;  // power plus rounding term, before the shift
  localparam int unsigned EnergyWidth = 19;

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
  localparam int unsigned WindowSize = 2 * VerifyWindow + 1;

  // CONTROL
  localparam int unsigned ThreshMultWidth = 24;  // unsigned Q8.16
  localparam int unsigned ThreshFracWidth = 16;
  localparam int unsigned DwellIdWidth = 2;
  localparam int unsigned BlockSlew = 4096;
  localparam int unsigned RecentreGuard = 8;  // half-chips from a line edge
  localparam int unsigned RecentreDepth = 64;
  localparam int unsigned RefillSteps = RecentreDepth + VerifyWindow + 1;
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
    logic [SegLenWidth-1:0]      seg_len;       // M, sets the offset removed from a coherent sum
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

  // Hypotheses of the verify window
  typedef struct packed {
    logic                   valid;
    logic [AcqHypWidth-1:0] index;
  } window_hyp_t;

  typedef window_hyp_t [WindowSize-1:0] window_t;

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

  // Drain controls shared by the sixteen lanes, one group of fields per pipeline stage
  typedef struct packed {
    logic                        select;       // stage 0, capture the shadow at the chain head
    logic                        square;       // stage 1, form the power
    logic [PowerWidth-1:0]       half;         // rounding term of the energy shift
    logic                        scale;        // stage 2, shift the power
    logic [EnergyShiftWidth-1:0] shift;
    logic                        update;       // stage 3, read-modify-write
    logic                        load;
    logic                        odd;          // the cell is the high half of its row
    logic                        rd_en;
    logic [RowWidth-1:0]         rd_addr;
    logic                        wr_en;
    logic [RowWidth-1:0]         wr_addr;
    logic                        clear;        // stage 0 of the last segment, result cleared
    logic                        evaluate;     // stage 4, cell of the last segment
    logic [MemberWidth-1:0]      eval_member;
    logic [PassWidth-1:0]        eval_pass;
  } lane_ctrl_t;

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

  // Dwell outcome for the code-rate handover, valid in the decision cycle
  typedef struct packed {
    logic                       dwell_start;
    logic                       decide;        // search or verify dwell decided, not training
    logic                       verify;
    logic                       position;      // the dwell crossed with its maximum off the edges
    logic [AcqHypWidth-1:0]     index;
    logic [SegLenWidth-1:0]     seg_len;       // M of the dwell
    logic [DwellLenWidth-1:0]   dwell_len;     // N of the dwell
    logic                       period_short;  // 2P <= 4096, positions wrap
    logic [AcqHypWidth:0]       period;        // 2P in half-chips
    logic [CodeOffsetWidth-1:0] bin;           // signed bin offset in use
  } dwell_info_t;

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

  // Cell after a segment, written in the first segment of a dwell and added in the others
  function automatic logic [CellWidth-1:0] next_cell(
      input logic load, input logic [CellWidth-1:0] value, input logic [EnergyWidth-1:0] energy);
    logic [CellWidth:0] total;
    total = {1'b0, value} + (CellWidth + 1)'(energy);
    if (load) return CellWidth'(energy);
    return total[CellWidth] ? '1 : total[CellWidth-1:0];
  endfunction

  function automatic logic [CellWidth-1:0] add_saturate(input logic [CellWidth-1:0] value,
                                                        input logic [EnergyWidth-1:0] energy);
    logic [CellWidth:0] total;
    total = {1'b0, value} + (CellWidth + 1)'(energy);
    return total[CellWidth] ? '1 : total[CellWidth-1:0];
  endfunction

  // Power of a coherent sum plus a rounding term, below 2^20. Each magnitude is taken in ones'
  // complement and corrected by one extra row, and each square sums only the partial products on
  // and above its diagonal, so one carry-save tree holds both parts.
  function automatic logic [PowerWidth-1:0] power(input coh_t value,
                                                  input logic [PowerWidth-1:0] half);
    logic [  MagWidth-1:0] magnitude[2];
    logic                  negative [2];
    logic [PowerWidth-1:0] total;
    negative[0] = value.re[CohWidth-1];
    negative[1] = value.im[CohWidth-1];
    magnitude[0] = value.re[MagWidth-1:0] ^ {MagWidth{negative[0]}};
    magnitude[1] = value.im[MagWidth-1:0] ^ {MagWidth{negative[1]}};
    total = half;
    for (int part = 0; part < 2; part++) begin
      for (int bit_index = 0; bit_index < MagWidth; bit_index++) begin
        logic [PowerWidth-1:0] row;
        row = PowerWidth'(magnitude[part] >> (bit_index + 1)) << (2 * bit_index + 2);
        row[2*bit_index] = 1'b1;
        total = total + (magnitude[part][bit_index] ? row : '0);
      end
      total = total + (negative[part] ? PowerWidth'({magnitude[part], 1'b1}) : '0);
    end
    return total;
  endfunction

  // Rounding term of an energy shift
  function automatic logic [PowerWidth-1:0] power_half(input logic [EnergyShiftWidth-1:0] shift);
    return (shift == '0) ? '0 : (PowerWidth'(1) << (shift - 1'b1));
  endfunction

  // Sample plus 8, an unsigned 4-bit value
  function automatic logic [SampleWidth-1:0] offset_term(
      input logic signed [SampleWidth-1:0] value);
    return {~value[SampleWidth-1], value[SampleWidth-2:0]};
  endfunction

  // Coherent accumulation in offset binary. Each term is the sample plus 8 (the sign bit
  // inverted), so the add is four bits wide with an increment above, and the sum is restarted at
  // -8 M to remove the offset. The arithmetic is modulo 2^10 and the final sum is exact.
  function automatic logic signed [CohWidth-1:0] accumulate_offset(
      input logic [CohWidth-1:0] sum, input logic [SampleWidth-1:0] term, input logic restart,
      input logic [CohWidth-1:0] preload);
    logic [ CohWidth-1:0] base;
    logic [SampleWidth:0] low;
    base = restart ? preload : sum;
    low  = {1'b0, base[SampleWidth-1:0]} + {1'b0, term};
    return {
      base[CohWidth-1:SampleWidth] + (CohWidth - SampleWidth)'(low[SampleWidth]),
      low[SampleWidth-1:0]
    };
  endfunction

  // Coherent accumulation. A pass holds at most 64 samples of magnitude 7, so the sum stays
  // inside +-448 and needs no saturation.
  function automatic logic signed [CohWidth-1:0] accumulate(
      input logic signed [CohWidth-1:0] sum, input logic signed [SampleWidth-1:0] value,
      input logic restart);
    logic signed [CohWidth-1:0] base;
    base = restart ? '0 : sum;
    return base + {{(CohWidth - SampleWidth) {value[SampleWidth-1]}}, value};
  endfunction

endpackage
