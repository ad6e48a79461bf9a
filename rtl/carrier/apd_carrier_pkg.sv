// Local widths and bundles of carrier recovery.
package apd_carrier_pkg;

  // DESPREADER AND ARMS
  localparam int unsigned ProductWidth = 20;  // sample times shaped chip
  localparam int unsigned PromptShift = 3;
  localparam int unsigned ArmWidth = 32;  // part sums
  localparam int unsigned CountWidth = 16;  // samples per half-symbol
  localparam int unsigned NormWidth = 16;  // shifted and normalized arms

  // SEQUENCER AND LOOP
  localparam int unsigned OperandWidth = 18;
  localparam int unsigned MulWidth = 2 * OperandWidth;
  localparam int unsigned GainWidth = 24;  // AGC gain, Q4.20
  localparam int unsigned GainHighWidth = 16;  // Q4.12 slice used by the multiplier
  localparam logic [GainWidth-1:0] GainReset = 24'h10_0000;
  localparam logic [GainWidth-1:0] GainMin = 24'h00_1000;
  localparam logic [GainWidth-1:0] GainMax = 24'hFF_FFFF;
  localparam int unsigned ErrorWidth = 16;  // Costas error
  localparam int unsigned ErrorBound = 1024;  // four times the error rms at the AGC levels
  localparam int unsigned AgcErrorWidth = 17;
  localparam int unsigned LoopWidth = 64;  // integrators, Q32.32
  localparam int unsigned LoopFrac = 32;
  localparam int unsigned SweepWidth = 40;  // sweep register, Q32.8
  localparam int unsigned SweepFrac = 8;
  localparam int unsigned PullinBoundWidth = 18;  // V1 integer part below CARRIER_TRACK
  localparam int unsigned AverageFrac = 16;  // V1 average in CARRIER_VERIFY
  localparam int unsigned AverageWidth = PullinBoundWidth + AverageFrac;
  localparam int unsigned AverageShiftMax = 10;
  localparam int unsigned DopplerMeanFrac = 12;  // Doppler word mean, weight floor 2^-12

  // LOCK DETECTOR
  localparam int unsigned PowerWidth = 32;  // I^2 + Q^2 and I^2 - Q^2
  localparam int unsigned CrossWidth = 33;  // split-arm dot and cross products
  localparam int unsigned DumpWidth = 48;  // C and P sums
  localparam int unsigned FreqSumWidth = 50;  // X and Y sums
  localparam int unsigned MetricWidth = 16;

  typedef struct packed {
    logic signed [ArmWidth-1:0] i1;
    logic signed [ArmWidth-1:0] q1;
    logic signed [ArmWidth-1:0] i2;
    logic signed [ArmWidth-1:0] q2;
  } arm_parts_t;

  // Part sums of one half-symbol, valid for one cycle after the hsym strobe
  typedef struct packed {
    logic       valid;
    arm_parts_t parts;
  } arm_dump_t;

  // Mode decoded from the receive state
  typedef struct packed {
    logic arms_on;      // CODE_PULLIN or later
    logic loop_on;      // CARRIER_SWEEP or later
    logic sweep_state;  // CARRIER_SWEEP
    logic verify_on;    // CARRIER_VERIFY or later
    logic track_on;     // CARRIER_TRACK or later
    logic sweep_entry;  // first cycle of CARRIER_SWEEP
    logic fast;         // fast reacquisition pass
  } carrier_mode_t;

  // Arm products of one update for the lock detector
  typedef struct packed {
    logic                         valid;
    logic signed [PowerWidth-1:0] coherent;  // I^2 - Q^2
    logic [PowerWidth-1:0]        total;     // I^2 + Q^2
    logic signed [CrossWidth-1:0] dot;       // real part of P2 conj(P1)
    logic signed [CrossWidth-1:0] turn;      // imaginary part of P2 conj(P1)
  } arm_power_t;

  // Configuration used by the update sequencer
  typedef struct packed {
    logic signed [31:0] sweep_low;
    logic signed [31:0] sweep_high;
    logic [23:0]        sweep_step;
    logic [15:0]        pull_k1;
    logic [5:0]         pull_k1_shift;
    logic [15:0]        pull_k2;
    logic [5:0]         pull_k2_shift;
    logic [15:0]        track_k1;
    logic [5:0]         track_k1_shift;
    logic [15:0]        track_k2;
    logic [5:0]         track_k2_shift;
    logic [15:0]        track_k3;
    logic [5:0]         track_k3_shift;
    logic [4:0]         arm_shift;
    logic [15:0]        arm_ref;
    logic [15:0]        coh_ref;
    logic [4:0]         agc_fast_shift;
    logic [4:0]         agc_slow_shift;
  } loop_cfg_t;

  // Configuration used by the lock detector
  typedef struct packed {
    logic [11:0] prelock_len;
    logic [15:0] verify_len;
    logic [7:0]  prelock_frac;
    logic [7:0]  lock_frac;
    logic [7:0]  falselock_frac;
    logic [15:0] skip_len;
    logic [15:0] settle_len;
  } lockdet_cfg_t;

endpackage
