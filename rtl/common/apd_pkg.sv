// Shared widths, inter-unit bundles and state encodings of the receiver.
package apd_pkg;

  // CLOCK AND SAMPLE RATES
  localparam int unsigned DecimFactor = 16;  // clk cycles per baseband sample
  localparam int unsigned SlotCycles = DecimFactor;

  // FRONT END
  localparam int unsigned AdcWidth = 12;
  localparam int unsigned VgaWidth = 8;
  localparam int unsigned NcoPhaseWidth = 32;
  localparam int unsigned BbWidth = 12;  // baseband I and Q after digital gain
  localparam int unsigned AgcLevelWidth = 16;

  // CODE GENERATOR
  localparam int unsigned LfsrStagesMax = 20;
  localparam int unsigned LfsrLenWidth = 5;
  localparam int unsigned CodePeriodWidth = 20;  // chips
  localparam int unsigned HalfChipWidth = CodePeriodWidth + 1;  // half-chip index in a period
  localparam int unsigned CodeNcoWidth = 48;  // half-chips per sample, 2^-48 units
  localparam int unsigned CodeOffsetWidth = 36;  // signed rate offsets, same units
  localparam int unsigned SlewWidth = 13;  // half-chips, 0 to 4096
  localparam int unsigned ShapedWidth = 8;  // shaped prompt replica
  localparam int unsigned AidRatioWidth = 24;

  // ACQUISITION
  localparam int unsigned AcqCorrelators = 256;
  localparam int unsigned AcqWays = 16;
  localparam int unsigned AcqHypotheses = AcqCorrelators * AcqWays;
  localparam int unsigned AcqHypWidth = $clog2(AcqHypotheses);
  localparam int unsigned AcqEnergyWidth = 32;
  localparam int unsigned SegLenWidth = 7;  // M, 32 to 64
  localparam int unsigned SegLenMin = 32;
  localparam int unsigned SegLenMax = 64;
  localparam int unsigned DwellLenWidth = 16;
  localparam int unsigned RateBinWidth = 6;

  // TRACKING
  localparam int unsigned DopplerWidth = 32;  // carrier NCO increment units, signed
  localparam int unsigned PromptWidth = 16;  // despread prompt I and Q
  localparam int unsigned HsymRateWidth = 32;  // half-symbols per sample, 2^-32 units
  localparam int unsigned GainShiftWidth = 5;
  localparam int unsigned PullWideWidth = 2;  // wide gears at the start of code pull-in
  localparam int unsigned LoopGainWidth = 16;
  localparam int unsigned LockFracWidth = 8;  // unsigned fraction, 2^-8 units

  // SOFT SYMBOLS AND HOST
  localparam int unsigned SoftWidth = 6;
  localparam int unsigned AxisDataWidth = 8;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned ApbStrbWidth = ApbDataWidth / 8;
  localparam int unsigned TimeoutWidth = 16;  // units of 2^TimeoutPrescaleLog2 cycles
  localparam int unsigned TimeoutPrescaleLog2 = 16;

  // RECEIVE STATE
  typedef enum logic [3:0] {
    RxIdle          = 4'd0,
    RxAgcSettle     = 4'd1,
    RxPnSearch      = 4'd2,
    RxPnVerify      = 4'd3,
    RxCodePullin    = 4'd4,
    RxCarrierSweep  = 4'd5,
    RxCarrierVerify = 4'd6,
    RxCarrierTrack  = 4'd7,
    RxSymbolSync    = 4'd8,
    RxDataValid     = 4'd9
  } rx_state_e;

  // DATA BUNDLES
  typedef struct packed {
    logic signed [BbWidth-1:0] re;
    logic signed [BbWidth-1:0] im;
  } bb_cplx_t;

  // One baseband sample, valid one cycle in every SlotCycles
  typedef struct packed {
    logic             valid;
    bb_cplx_t sample;
  } bb_t;

  // Baseband sample joined with its replica chips (chip bit 1 means -1)
  typedef struct packed {
    logic                          valid;
    bb_cplx_t sample;
    logic                          early;
    logic                          prompt;
    logic                          late;
    logic signed [ShapedWidth-1:0] shaped;   // band-limited prompt
    logic                          step;     // half-chip register stepped
    logic                          slewing;  // discard this sample
    logic                          epoch;    // prompt at chip 0 of the period
    logic [HalfChipWidth-1:0]      phase;    // prompt half-chip index
  } replica_t;

  typedef struct packed {
    logic signed [PromptWidth-1:0] re;
    logic signed [PromptWidth-1:0] im;
  } prompt_cplx_t;

  // Despread prompt sample from carrier recovery
  typedef struct packed {
    logic         valid;
    prompt_cplx_t value;
  } prompt_t;

  // Half-symbol boundary; the sample just accumulated was the last of a half-symbol
  typedef struct packed {
    logic valid;
    logic second;  // the half-symbol that ended is the second half of a symbol
  } hsym_t;

  typedef struct packed {
    logic                        valid;
    logic signed [SoftWidth-1:0] value;
  } symbol_t;

  // Replica slew request, accepted when codegen is not busy
  typedef struct packed {
    logic                 valid;
    logic                 advance;  // 0 delays the replica, 1 advances it
    logic [SlewWidth-1:0] count;    // half-chips
  } slew_t;

  // Closed code rate at the handover from verify to pull-in, offset from the programmed rate
  typedef struct packed {
    logic                              valid;  // pulse, with the verify pass
    logic signed [CodeOffsetWidth-1:0] rate;
  } code_rate_t;

  // SUPERVISOR CONTROL AND UNIT EVENTS
  typedef struct packed {
    rx_state_e state;
    logic      entry;         // first cycle of the state
    logic      dttl_restart;  // SYMBOL_SYNC timeout restarts the DTTL
    logic      fast_reacq;    // the current pass is a fast reacquisition
    logic      locks_held;    // every lock of the state held at its last evaluation
  } sup_ctrl_t;

  typedef struct packed {
    logic agc_settled;           // level
    logic acq_detect;            // pulse, search crossed the threshold
    logic acq_verified;          // pulse, verify passed and slew done
    logic acq_verify_fail;       // pulse
    logic acq_search_wrap;       // pulse, all bins searched with no detection
    logic pn_lock;               // level, hold-in
    logic pn_miss;               // pulse, a hold-in dwell missed
    logic code_settled;          // level
    logic timing_settled;        // level, noncoherent half-symbol timing
    logic timing_no_transition;  // level, no transitions seen within the programmed time
    logic carrier_prelock;       // level
    logic carrier_lock;          // level, verified
    logic carrier_settled;       // level, tracking settled
    logic symbol_lock;           // level
    logic ambiguity_resolved;    // level
  } events_t;

  // CONFIGURATION (active set)
  typedef struct packed {
    logic [NcoPhaseWidth-1:0] if_word;     // carrier NCO increment at zero Doppler
    logic [AgcLevelWidth-1:0] agc_ref;     // target mean magnitude
    logic [3:0]               agc_shift;   // AGC loop gain 2^-shift
    logic [VgaWidth-1:0]      vga_init;
    logic                     vga_freeze;
    logic [15:0]              settle_len;  // baseband samples inside the settle window
  } frontend_cfg_t;

  typedef struct packed {
    logic [CodeNcoWidth-1:0]    chip_rate;   // code NCO increment, 2*Rc/Fbb in 2^-48
    logic [LfsrStagesMax-1:0]   lfsr1_taps;
    logic [LfsrStagesMax-1:0]   lfsr1_init;
    logic [LfsrLenWidth-1:0]    lfsr1_len;   // stages minus one
    logic [LfsrStagesMax-1:0]   lfsr2_taps;
    logic [LfsrStagesMax-1:0]   lfsr2_init;
    logic [LfsrLenWidth-1:0]    lfsr2_len;
    logic                       gold;        // XOR the second LFSR into the code
    logic [CodePeriodWidth-1:0] period;      // chips per code period
  } codegen_cfg_t;

  typedef struct packed {
    logic [SegLenWidth-1:0]     seg_len;        // M
    logic [DwellLenWidth-1:0]   dwell_len;      // segments per dwell
    logic [4:0]                 energy_shift;
    logic [3:0]                 input_shift;    // correlator input requantization
    logic [23:0]                thresh_mult;    // unsigned Q8.16
    logic [3:0]                 floor_shift;    // noise-floor recursion gain 2^-shift
    logic [3:0]                 verify_a;
    logic [3:0]                 verify_b;
    logic [7:0]                 holdin_misses;
    logic [CodeOffsetWidth-1:0] bin_step;       // signed
    logic [RateBinWidth-1:0]    bin_count;
    logic [9:0]                 code_blocks;    // 4096-half-chip blocks per code
    logic [3:0]                 holdin_shift;   // prompt requantization for hold-in
    logic [15:0]                holdin_mult;    // unsigned Q8.8
  } acq_cfg_t;

  typedef struct packed {
    logic [GainShiftWidth-1:0] pull_kp_shift;
    logic [GainShiftWidth-1:0] pull_ki_shift;
    logic [GainShiftWidth-1:0] track_kp_shift;
    logic [GainShiftWidth-1:0] track_ki_shift;
    logic [PullWideWidth-1:0]  pull_wide;
    logic [7:0]                settle_len;      // loop updates
    logic [15:0]               settle_thresh;
    logic [AidRatioWidth-1:0]  aid_ratio;       // code offset per Doppler word step
    logic [3:0]                corr_shift;      // coherent sum shift before squaring
  } dll_cfg_t;

  typedef struct packed {
    logic [DopplerWidth-1:0]  sweep_low;       // signed
    logic [DopplerWidth-1:0]  sweep_high;      // signed
    logic [23:0]              sweep_step;      // per loop update, Q16.8
    logic [LoopGainWidth-1:0] pull_k1;
    logic [5:0]               pull_k1_shift;
    logic [LoopGainWidth-1:0] pull_k2;
    logic [5:0]               pull_k2_shift;
    logic [LoopGainWidth-1:0] track_k1;
    logic [5:0]               track_k1_shift;
    logic [LoopGainWidth-1:0] track_k2;
    logic [5:0]               track_k2_shift;
    logic [LoopGainWidth-1:0] track_k3;
    logic [5:0]               track_k3_shift;
    logic [4:0]               arm_shift;       // part sums to 16 bits
    logic [15:0]              arm_ref;         // noncoherent AGC level
    logic [15:0]              coh_ref;         // coherent AGC level
    logic [4:0]               agc_fast_shift;
    logic [4:0]               agc_slow_shift;
    logic [11:0]              prelock_len;     // half-symbols per short dump
    logic [15:0]              verify_len;      // half-symbols per long dump
    logic [LockFracWidth-1:0] prelock_frac;
    logic [LockFracWidth-1:0] lock_frac;
    logic [7:0]               falselock_frac;  // Q2.6 tangent
    logic [15:0]              skip_len;        // loop updates
    logic [15:0]              settle_len;      // half-symbols
  } carrier_cfg_t;

  typedef struct packed {
    logic [HsymRateWidth-1:0]  hsym_rate;        // timing NCO increment
    logic [GainShiftWidth-1:0] timing_kp_shift;
    logic [GainShiftWidth-1:0] timing_ki_shift;
    logic [GainShiftWidth-1:0] dttl_kp_shift;
    logic [GainShiftWidth-1:0] dttl_ki_shift;
    logic [1:0]                dttl_window;      // mid-phase window 2^-n half-symbol
    logic [3:0]                arm_shift;        // in-phase arm requantization
    logic [15:0]               settle_len;       // half-symbols
    logic [15:0]               settle_thresh;    // averaged timing error, Q1.15
    logic [11:0]               scan_len;         // half-symbols per transition block
    logic [15:0]               notrans_len;      // half-symbols
    logic [3:0]                lock_shift;       // lock average 2^-shift
    logic [15:0]               lock_thresh;      // signed, 1/16 soft LSB
    logic [11:0]               ambig_len;        // symbols per block
    logic [7:0]                ambig_margin;
    logic [7:0]                amp_ref;          // mean soft magnitude
    logic [3:0]                amp_shift;        // amplitude loop step 2^-shift
  } symsync_cfg_t;

  typedef struct packed {
    logic [TimeoutWidth-1:0] timeout_agc;
    logic [TimeoutWidth-1:0] timeout_pullin;
    logic [TimeoutWidth-1:0] timeout_sweep;
    logic [TimeoutWidth-1:0] timeout_cverify;
    logic [TimeoutWidth-1:0] timeout_ctrack;
    logic [TimeoutWidth-1:0] timeout_symsync;
    logic [15:0]             eval_len;         // half-symbols per evaluation interval
    logic [7:0]              dropout_count;    // missing intervals before a dropout
  } supervisor_cfg_t;

  typedef struct packed {logic enable;} host_ctrl_t;

  // STATUS
  typedef struct packed {
    logic [VgaWidth-1:0]      vga_gain;
    logic [AgcLevelWidth-1:0] level;
    logic [15:0]              digital_gain;  // unsigned Q4.12
  } frontend_status_t;

  typedef struct packed {
    logic [AcqHypWidth-1:0]    peak_index;
    logic [AcqEnergyWidth-1:0] peak_energy;
    logic [AcqEnergyWidth-1:0] noise_floor;
    logic [AcqEnergyWidth-1:0] threshold;
    logic [AcqHypWidth:0]      cross_count;
    logic [15:0]               dwell_count;
    logic [15:0]               detect_count;
    logic [RateBinWidth-1:0]   bin;
    logic [15:0]               wrap_count;    // search restarts, saturating
  } acq_status_t;

  typedef struct packed {
    logic [CodePeriodWidth-1:0] code_chip;    // prompt chip index at the last epoch read
    logic [CodeOffsetWidth-1:0] rate_offset;  // total rate offset in use
  } codegen_status_t;

  typedef struct packed {
    logic [15:0]                discriminator;
    logic [CodeOffsetWidth-1:0] integrator;
  } dll_status_t;

  typedef struct packed {
    logic [DopplerWidth-1:0] doppler;
    logic [15:0]             lock_metric;      // C/P of the last long dump, Q1.15
    logic [15:0]             arm_gain;         // Q4.12
    logic [7:0]              falselock_count;
    logic [DopplerWidth-1:0] doppler_avg;      // averaged Doppler word, signed
  } carrier_status_t;

  typedef struct packed {
    logic [15:0] gain;          // amplitude gain, Q8.8
    logic [15:0] lock_metric;   // signed, 1/16 soft LSB
    logic [15:0] timing_error;  // signed Q1.15, averaged
    logic [11:0] count_even;    // transitions after even half-symbols, last block
    logic [11:0] count_odd;
    logic        mid_parity;    // parity of first halves
  } symsync_status_t;

  typedef struct packed {
    rx_state_e state;
    logic      dropout;       // pulse
    logic      timeout;       // pulse
    logic      notrans_flag;  // sticky, SYMBOL_SYNC timed out
  } supervisor_status_t;

  // FAST REACQUISITION
  localparam int unsigned ReacqWindowWidth = 8;  // half-chips either side of the replica

  typedef struct packed {
    logic                        enable;
    logic [ReacqWindowWidth-1:0] window;
    logic [TimeoutWidth-1:0]     timeout_reacq;  // fast PN_VERIFY and CARRIER_SWEEP
  } reacq_cfg_t;

  // Valid while fast_reacq is set
  typedef struct packed {
    logic                        coast;    // code NCO keeps its last total rate
    logic [ReacqWindowWidth-1:0] window;   // verify window around the coasting replica
    logic [DopplerWidth-1:0]     doppler;  // signed, last half-symbol with PN and carrier lock
  } reacq_t;

  // TELEMETRY
  localparam int unsigned TelemetryDbWidth = 16;  // signed Q8.8 dB

  typedef struct packed {
    logic                               valid;       // carrier lock at the last estimate
    logic signed [TelemetryDbWidth-1:0] cn0;         // dB-Hz
    logic signed [TelemetryDbWidth-1:0] esn0;        // dB
    logic signed [31:0]                 doppler;     // Hz, Q28.4
    logic [HalfChipWidth-1:0]           code_phase;  // prompt half-chip index
  } telemetry_t;

endpackage
