// Register map, configuration set and reset values of the host interface.
package apd_hostif_pkg;

  import apd_pkg::*;

  localparam int unsigned RegWidth = ApbDataWidth;
  localparam logic [RegWidth-1:0] BlockId = 32'h4150_4431;  // "APD1"

  // CONTROL AND STATUS
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegApply = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegRxState = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegRxEvents = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegFifoStatus = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegSymbolCount = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegOverflowCount = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegDropoutCount = 12'h028;

  // UNIT STATUS SNAPSHOT
  localparam logic [ApbAddrWidth-1:0] RegFeStatus = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegFeDigitalGain = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegCgChip = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegCgRateLow = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] RegCgRateHigh = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegAcqPeakIndex = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegAcqPeakEnergy = 12'h058;
  localparam logic [ApbAddrWidth-1:0] RegAcqNoiseFloor = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] RegAcqThreshold = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegAcqCrossCount = 12'h064;
  localparam logic [ApbAddrWidth-1:0] RegAcqCounts = 12'h068;
  localparam logic [ApbAddrWidth-1:0] RegDllDiscriminator = 12'h06C;
  localparam logic [ApbAddrWidth-1:0] RegDllIntegratorLow = 12'h070;
  localparam logic [ApbAddrWidth-1:0] RegDllIntegratorHigh = 12'h074;
  localparam logic [ApbAddrWidth-1:0] RegCrDoppler = 12'h078;
  localparam logic [ApbAddrWidth-1:0] RegCrLock = 12'h07C;
  localparam logic [ApbAddrWidth-1:0] RegCrArmGain = 12'h080;
  localparam logic [ApbAddrWidth-1:0] RegSsGain = 12'h084;
  localparam logic [ApbAddrWidth-1:0] RegSsTiming = 12'h088;
  localparam logic [ApbAddrWidth-1:0] RegSsTransitions = 12'h08C;
  localparam logic [ApbAddrWidth-1:0] RegTlmRatio = 12'h090;
  localparam logic [ApbAddrWidth-1:0] RegTlmDoppler = 12'h094;
  localparam logic [ApbAddrWidth-1:0] RegTlmCodePhase = 12'h098;
  localparam logic [ApbAddrWidth-1:0] RegAcqRestarts = 12'h09C;

  // CONFIGURATION, SHADOW SET
  localparam logic [ApbAddrWidth-1:0] RegFeIfWord = 12'h100;
  localparam logic [ApbAddrWidth-1:0] RegFeAgc = 12'h104;
  localparam logic [ApbAddrWidth-1:0] RegFeVga = 12'h108;
  localparam logic [ApbAddrWidth-1:0] RegFeSettle = 12'h10C;

  localparam logic [ApbAddrWidth-1:0] RegCgChipRateLow = 12'h140;
  localparam logic [ApbAddrWidth-1:0] RegCgChipRateHigh = 12'h144;
  localparam logic [ApbAddrWidth-1:0] RegCgLfsr1Taps = 12'h148;
  localparam logic [ApbAddrWidth-1:0] RegCgLfsr1Init = 12'h14C;
  localparam logic [ApbAddrWidth-1:0] RegCgLfsr2Taps = 12'h150;
  localparam logic [ApbAddrWidth-1:0] RegCgLfsr2Init = 12'h154;
  localparam logic [ApbAddrWidth-1:0] RegCgCode = 12'h158;
  localparam logic [ApbAddrWidth-1:0] RegCgPeriod = 12'h15C;

  localparam logic [ApbAddrWidth-1:0] RegAcqSegment = 12'h180;
  localparam logic [ApbAddrWidth-1:0] RegAcqVerify = 12'h184;
  localparam logic [ApbAddrWidth-1:0] RegAcqShift = 12'h188;
  localparam logic [ApbAddrWidth-1:0] RegAcqThreshMult = 12'h18C;
  localparam logic [ApbAddrWidth-1:0] RegAcqBinStepLow = 12'h190;
  localparam logic [ApbAddrWidth-1:0] RegAcqBinStepHigh = 12'h194;
  localparam logic [ApbAddrWidth-1:0] RegAcqBins = 12'h198;
  localparam logic [ApbAddrWidth-1:0] RegAcqHoldin = 12'h19C;

  localparam logic [ApbAddrWidth-1:0] RegDllGain = 12'h1C0;
  localparam logic [ApbAddrWidth-1:0] RegDllSettle = 12'h1C4;
  localparam logic [ApbAddrWidth-1:0] RegDllAidRatio = 12'h1C8;
  localparam logic [ApbAddrWidth-1:0] RegDllCorrShift = 12'h1CC;

  localparam logic [ApbAddrWidth-1:0] RegCrSweepLow = 12'h200;
  localparam logic [ApbAddrWidth-1:0] RegCrSweepHigh = 12'h204;
  localparam logic [ApbAddrWidth-1:0] RegCrSweepStep = 12'h208;
  localparam logic [ApbAddrWidth-1:0] RegCrPullK1 = 12'h20C;
  localparam logic [ApbAddrWidth-1:0] RegCrPullK2 = 12'h210;
  localparam logic [ApbAddrWidth-1:0] RegCrTrackK1 = 12'h214;
  localparam logic [ApbAddrWidth-1:0] RegCrTrackK2 = 12'h218;
  localparam logic [ApbAddrWidth-1:0] RegCrTrackK3 = 12'h21C;
  localparam logic [ApbAddrWidth-1:0] RegCrArm = 12'h220;
  localparam logic [ApbAddrWidth-1:0] RegCrCoherent = 12'h224;
  localparam logic [ApbAddrWidth-1:0] RegCrLockLen = 12'h228;
  localparam logic [ApbAddrWidth-1:0] RegCrLockFrac = 12'h22C;
  localparam logic [ApbAddrWidth-1:0] RegCrSettle = 12'h230;

  localparam logic [ApbAddrWidth-1:0] RegSsHsymRate = 12'h240;
  localparam logic [ApbAddrWidth-1:0] RegSsLoopGain = 12'h244;
  localparam logic [ApbAddrWidth-1:0] RegSsDttl = 12'h248;
  localparam logic [ApbAddrWidth-1:0] RegSsSettle = 12'h24C;
  localparam logic [ApbAddrWidth-1:0] RegSsScan = 12'h250;
  localparam logic [ApbAddrWidth-1:0] RegSsLock = 12'h254;
  localparam logic [ApbAddrWidth-1:0] RegSsAmbiguity = 12'h258;
  localparam logic [ApbAddrWidth-1:0] RegSsAmplitude = 12'h25C;

  localparam logic [ApbAddrWidth-1:0] RegSupTimeout0 = 12'h280;
  localparam logic [ApbAddrWidth-1:0] RegSupTimeout1 = 12'h284;
  localparam logic [ApbAddrWidth-1:0] RegSupTimeout2 = 12'h288;
  localparam logic [ApbAddrWidth-1:0] RegSupDropout = 12'h28C;
  localparam logic [ApbAddrWidth-1:0] RegSupReacq = 12'h290;

  // The active set reads back at the shadow address plus this offset
  localparam logic [ApbAddrWidth-1:0] ActiveOffset = 12'h400;

  // CTRL BITS
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlSoftReset = 1;
  localparam int unsigned CtrlSnapshot = 2;
  localparam int unsigned CtrlCountClear = 3;

  localparam int unsigned SoftResetCycles = 16;

  // APPLY LIMITS
  localparam logic [AgcLevelWidth-1:0] AgcRefMin = 16'd16;
  localparam logic [AgcLevelWidth-1:0] AgcRefMax = 16'd1000;
  localparam logic [3:0] AgcShiftMin = 4'd1;
  localparam logic [CodeNcoWidth-1:0] ChipRateMin = 48'h0C49_BA5E_353F;  // 0.5 Mchip/s
  localparam logic [CodeNcoWidth-1:0] ChipRateMax = 48'h7AE1_47AE_147B;  // 5 Mchip/s
  localparam logic [HsymRateWidth-1:0] HsymRateMin = 32'h0010_0000;
  localparam logic [HsymRateWidth-1:0] HsymRateMax = 32'h1000_0000;

  // INTERRUPT CAUSES
  localparam int unsigned IrqPnLock = 0;
  localparam int unsigned IrqCarrierLock = 1;
  localparam int unsigned IrqSymbolLock = 2;
  localparam int unsigned IrqDataValid = 3;
  localparam int unsigned IrqDropout = 4;
  localparam int unsigned IrqTimeout = 5;
  localparam int unsigned IrqNoTransition = 6;
  localparam int unsigned IrqOverflow = 7;
  localparam int unsigned IrqApplyError = 8;
  localparam int unsigned IrqSearchWrap = 9;
  localparam int unsigned IrqTick = 10;
  localparam int unsigned IrqCauses = 11;

  // SOFT-SYMBOL FIFO
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoPtrWidth = $clog2(FifoDepth);
  localparam int unsigned FifoCountWidth = FifoPtrWidth + 1;

  // CONFIGURATION AND STATUS SETS
  typedef struct packed {
    frontend_cfg_t   frontend;
    codegen_cfg_t    codegen;
    acq_cfg_t        acq;
    dll_cfg_t        dll;
    carrier_cfg_t    carrier;
    symsync_cfg_t    symsync;
    supervisor_cfg_t supervisor;
    reacq_cfg_t      reacq;
  } cfg_set_t;

  typedef struct packed {
    frontend_status_t frontend;
    codegen_status_t  codegen;
    acq_status_t      acq;
    dll_status_t      dll;
    carrier_status_t  carrier;
    symsync_status_t  symsync;
    telemetry_t       telemetry;
  } status_set_t;

  // DESIGN-POINT RESET VALUES
  // Acquisition at 48.3 dB-Hz over +-60 kHz, 216 ksym/s, 3.08 Mchip/s, 1023-chip Gold code, IF
  // 80 MHz. Keep equal to the table in sw/gen_regs.py.
  localparam frontend_cfg_t FrontendReset = '{
      if_word: 32'h3D70_A3D7,
      agc_ref: 16'd640,
      agc_shift: 4'd2,
      vga_init: 8'd128,
      vga_freeze: 1'b0,
      settle_len: 16'd2048
  };

  localparam codegen_cfg_t CodegenReset = '{
      chip_rate: 48'h4BB1_AF3A_14CF,
      lfsr1_taps: 20'h00204,
      lfsr1_init: 20'h003FF,
      lfsr1_len: 5'd9,
      lfsr2_taps: 20'h003A6,
      lfsr2_init: 20'h003FF,
      lfsr2_len: 5'd9,
      gold: 1'b1,
      period: 20'd1023
  };

  localparam acq_cfg_t AcqReset = '{
      seg_len: 7'd48,
      dwell_len: 16'd15000,
      energy_shift: 5'd0,
      input_shift: 4'd7,
      thresh_mult: 24'd67929,
      floor_shift: 4'd3,
      verify_a: 4'd2,
      verify_b: 4'd3,
      holdin_misses: 8'd2,
      bin_step: 36'd378302369,
      bin_count: 6'd13,
      code_blocks: 10'd1,
      holdin_shift: 4'd10,
      holdin_mult: 16'd254
  };

  localparam dll_cfg_t DllReset = '{
      pull_kp_shift: 5'd29,
      pull_ki_shift: 5'd15,
      track_kp_shift: 5'd26,
      track_ki_shift: 5'd8,
      pull_wide: 2'd3,
      settle_len: 8'd64,
      settle_thresh: 16'd4096,
      aid_ratio: 24'd787411,
      corr_shift: 4'd0
  };

  localparam carrier_cfg_t CarrierReset = '{
      sweep_low: -32'sd773094,
      sweep_high: 32'sd773094,
      sweep_step: 24'd916,
      pull_k1: 16'd60592,
      pull_k1_shift: 6'd9,
      pull_k2: 16'd35907,
      pull_k2_shift: 6'd16,
      track_k1: 16'd46342,
      track_k1_shift: 6'd10,
      track_k2: 16'd32089,
      track_k2_shift: 6'd20,
      track_k3: 16'd44071,
      track_k3_shift: 6'd30,
      arm_shift: 5'd3,
      arm_ref: 16'd8192,
      coh_ref: 16'd1109,
      agc_fast_shift: 5'd8,
      agc_slow_shift: 5'd11,
      prelock_len: 12'd1024,
      verify_len: 16'd8192,
      prelock_frac: 8'd18,
      lock_frac: 8'd13,
      falselock_frac: 8'd64,
      skip_len: 16'd7200,
      settle_len: 16'd4096
  };

  localparam symsync_cfg_t SymsyncReset = '{
      hsym_rate: 32'd89060442,
      timing_kp_shift: 5'd16,
      timing_ki_shift: 5'd30,
      dttl_kp_shift: 5'd8,
      dttl_ki_shift: 5'd23,
      dttl_window: 2'd2,
      arm_shift: 4'd4,
      settle_len: 16'd16384,
      settle_thresh: 16'd1604,
      scan_len: 12'd1024,
      notrans_len: 16'd16384,
      lock_shift: 4'd10,
      lock_thresh: 16'd3,
      ambig_len: 12'd2560,
      ambig_margin: 8'd175,
      amp_ref: 8'd16,
      amp_shift: 4'd3
  };

  localparam supervisor_cfg_t SupervisorReset = '{
      timeout_agc: 16'd64,
      timeout_pullin: 16'd2543,
      timeout_sweep: 16'd15259,
      timeout_cverify: 16'd256,
      timeout_ctrack: 16'd512,
      timeout_symsync: 16'd1024,
      eval_len: 16'd432,
      dropout_count: 8'd4
  };

  localparam reacq_cfg_t ReacqReset = '{enable: 1'b0, window: 8'd4, timeout_reacq: 16'd1024};

  localparam cfg_set_t CfgReset = '{
      frontend: FrontendReset,
      codegen: CodegenReset,
      acq: AcqReset,
      dll: DllReset,
      carrier: CarrierReset,
      symsync: SymsyncReset,
      supervisor: SupervisorReset,
      reacq: ReacqReset
  };

endpackage
