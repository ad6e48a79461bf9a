// Local widths and bundles of the symbol synchronizer.
package apd_symsync_pkg;

  import apd_pkg::*;

  localparam int unsigned PhaseWidth = HsymRateWidth;
  localparam int unsigned SegmentWidth = 24;  // complex window segments
  localparam int unsigned WordWidth = 16;  // normalized window components
  localparam int unsigned EnergyWidth = 2 * WordWidth + 1;
  localparam int unsigned ArmWidth = 30;  // in-phase arm sums
  localparam int unsigned ArmWordWidth = 20;  // arm sums after arm_shift
  localparam int unsigned ErrorWidth = 16;  // loop error word
  localparam int unsigned GainWidth = 16;  // amplitude gain, U0.16
  localparam int unsigned GainRegWidth = 24;  // amplitude register, U0.24
  localparam int unsigned MetricWidth = 16;
  localparam int unsigned AmbigCountWidth = 12;
  localparam int unsigned SettleAverageShift = 7;
  localparam int signed SoftMax = 31;

  typedef struct packed {
    logic signed [SegmentWidth-1:0] re;
    logic signed [SegmentWidth-1:0] im;
  } segment_t;

  // Window membership of one sample
  typedef struct packed {
    logic strobe;   // last sample of a half-symbol
    logic a_in;
    logic a_last;
    logic b1_in;
    logic b1_last;
    logic b2_in;
    logic b2_last;
    logic c_in;
    logic c_last;
    logic m_in;
    logic m_last;
    logic h_last;   // full-width mid-phase window, always in
  } window_flags_t;

  // Loop error word
  typedef struct packed {
    logic                         valid;
    logic signed [ErrorWidth-1:0] value;
  } loop_error_t;

endpackage
