// Register decode, read and write of the host interface register map.
package apd_hostif_map_pkg;

  import apd_pkg::*;
  import apd_hostif_pkg::*;

  // CONFIGURATION DECODE
  // Every decode function takes a word-aligned byte address.
  function automatic logic cfg_mapped(logic [ApbAddrWidth-1:0] addr);
    unique case (addr)
      RegFeIfWord, RegFeAgc, RegFeVga, RegFeSettle,
      RegCgChipRateLow, RegCgChipRateHigh, RegCgLfsr1Taps, RegCgLfsr1Init,
      RegCgLfsr2Taps, RegCgLfsr2Init, RegCgCode, RegCgPeriod,
      RegAcqSegment, RegAcqVerify, RegAcqShift, RegAcqThreshMult,
      RegAcqBinStepLow, RegAcqBinStepHigh, RegAcqBins, RegAcqHoldin,
      RegDllGain, RegDllSettle, RegDllAidRatio, RegDllCorrShift,
      RegCrSweepLow, RegCrSweepHigh, RegCrSweepStep, RegCrPullK1, RegCrPullK2,
      RegCrTrackK1, RegCrTrackK2, RegCrTrackK3, RegCrArm, RegCrCoherent,
      RegCrLockLen, RegCrLockFrac, RegCrSettle,
      RegSsHsymRate, RegSsLoopGain, RegSsDttl, RegSsSettle, RegSsScan, RegSsLock,
      RegSsAmbiguity, RegSsAmplitude,
      RegSupTimeout0, RegSupTimeout1, RegSupTimeout2, RegSupDropout, RegSupReacq:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // CONFIGURATION READ
  function automatic logic [RegWidth-1:0] cfg_read(cfg_set_t cfg, logic [ApbAddrWidth-1:0] addr);
    logic [RegWidth-1:0] data;
    data = '0;
    unique case (addr)
      RegFeIfWord: data = cfg.frontend.if_word;
      RegFeAgc: begin
        data[15:0]  = cfg.frontend.agc_ref;
        data[19:16] = cfg.frontend.agc_shift;
      end
      RegFeVga: begin
        data[7:0] = cfg.frontend.vga_init;
        data[8]   = cfg.frontend.vga_freeze;
      end
      RegFeSettle: data[15:0] = cfg.frontend.settle_len;

      RegCgChipRateLow: data = cfg.codegen.chip_rate[31:0];
      RegCgChipRateHigh: data[15:0] = cfg.codegen.chip_rate[47:32];
      RegCgLfsr1Taps: data[19:0] = cfg.codegen.lfsr1_taps;
      RegCgLfsr1Init: data[19:0] = cfg.codegen.lfsr1_init;
      RegCgLfsr2Taps: data[19:0] = cfg.codegen.lfsr2_taps;
      RegCgLfsr2Init: data[19:0] = cfg.codegen.lfsr2_init;
      RegCgCode: begin
        data[4:0]  = cfg.codegen.lfsr1_len;
        data[12:8] = cfg.codegen.lfsr2_len;
        data[16]   = cfg.codegen.gold;
      end
      RegCgPeriod: data[19:0] = cfg.codegen.period;

      RegAcqSegment: begin
        data[6:0]   = cfg.acq.seg_len;
        data[31:16] = cfg.acq.dwell_len;
      end
      RegAcqVerify: begin
        data[3:0]   = cfg.acq.verify_a;
        data[7:4]   = cfg.acq.verify_b;
        data[23:16] = cfg.acq.holdin_misses;
      end
      RegAcqShift: begin
        data[4:0]   = cfg.acq.energy_shift;
        data[11:8]  = cfg.acq.input_shift;
        data[19:16] = cfg.acq.floor_shift;
      end
      RegAcqThreshMult:  data[23:0] = cfg.acq.thresh_mult;
      RegAcqBinStepLow:  data = cfg.acq.bin_step[31:0];
      RegAcqBinStepHigh: data[3:0] = cfg.acq.bin_step[35:32];
      RegAcqBins: begin
        data[5:0]  = cfg.acq.bin_count;
        data[17:8] = cfg.acq.code_blocks;
      end
      RegAcqHoldin: begin
        data[15:0]  = cfg.acq.holdin_mult;
        data[19:16] = cfg.acq.holdin_shift;
      end

      RegDllGain: begin
        data[4:0]   = cfg.dll.pull_kp_shift;
        data[6:5]   = cfg.dll.pull_wide;
        data[12:8]  = cfg.dll.pull_ki_shift;
        data[20:16] = cfg.dll.track_kp_shift;
        data[28:24] = cfg.dll.track_ki_shift;
      end
      RegDllSettle: begin
        data[7:0]   = cfg.dll.settle_len;
        data[31:16] = cfg.dll.settle_thresh;
      end
      RegDllAidRatio:  data[23:0] = cfg.dll.aid_ratio;
      RegDllCorrShift: data[3:0] = cfg.dll.corr_shift;

      RegCrSweepLow: data = cfg.carrier.sweep_low;
      RegCrSweepHigh: data = cfg.carrier.sweep_high;
      RegCrSweepStep: data[23:0] = cfg.carrier.sweep_step;
      RegCrPullK1: data[21:0] = {cfg.carrier.pull_k1_shift, cfg.carrier.pull_k1};
      RegCrPullK2: data[21:0] = {cfg.carrier.pull_k2_shift, cfg.carrier.pull_k2};
      RegCrTrackK1: data[21:0] = {cfg.carrier.track_k1_shift, cfg.carrier.track_k1};
      RegCrTrackK2: data[21:0] = {cfg.carrier.track_k2_shift, cfg.carrier.track_k2};
      RegCrTrackK3: data[21:0] = {cfg.carrier.track_k3_shift, cfg.carrier.track_k3};
      RegCrArm: data[20:0] = {cfg.carrier.arm_shift, cfg.carrier.arm_ref};
      RegCrCoherent: begin
        data[15:0]  = cfg.carrier.coh_ref;
        data[20:16] = cfg.carrier.agc_fast_shift;
        data[28:24] = cfg.carrier.agc_slow_shift;
      end
      RegCrLockLen: begin
        data[11:0]  = cfg.carrier.prelock_len;
        data[31:16] = cfg.carrier.verify_len;
      end
      RegCrLockFrac: begin
        data[7:0]   = cfg.carrier.prelock_frac;
        data[15:8]  = cfg.carrier.lock_frac;
        data[23:16] = cfg.carrier.falselock_frac;
      end
      RegCrSettle: data = {cfg.carrier.skip_len, cfg.carrier.settle_len};

      RegSsHsymRate: data = cfg.symsync.hsym_rate;
      RegSsLoopGain: begin
        data[4:0]   = cfg.symsync.timing_kp_shift;
        data[12:8]  = cfg.symsync.timing_ki_shift;
        data[20:16] = cfg.symsync.dttl_kp_shift;
        data[28:24] = cfg.symsync.dttl_ki_shift;
      end
      RegSsDttl: begin
        data[1:0]  = cfg.symsync.dttl_window;
        data[11:8] = cfg.symsync.arm_shift;
      end
      RegSsSettle: data = {cfg.symsync.settle_thresh, cfg.symsync.settle_len};
      RegSsScan: begin
        data[11:0]  = cfg.symsync.scan_len;
        data[31:16] = cfg.symsync.notrans_len;
      end
      RegSsLock: data[19:0] = {cfg.symsync.lock_shift, cfg.symsync.lock_thresh};
      RegSsAmbiguity: begin
        data[11:0]  = cfg.symsync.ambig_len;
        data[23:16] = cfg.symsync.ambig_margin;
      end
      RegSsAmplitude: begin
        data[7:0]  = cfg.symsync.amp_ref;
        data[11:8] = cfg.symsync.amp_shift;
      end

      RegSupTimeout0: data = {cfg.supervisor.timeout_pullin, cfg.supervisor.timeout_agc};
      RegSupTimeout1: data = {cfg.supervisor.timeout_cverify, cfg.supervisor.timeout_sweep};
      RegSupTimeout2: data = {cfg.supervisor.timeout_symsync, cfg.supervisor.timeout_ctrack};
      RegSupDropout: begin
        data[15:0]  = cfg.supervisor.eval_len;
        data[23:16] = cfg.supervisor.dropout_count;
      end
      RegSupReacq: begin
        data[0]     = cfg.reacq.enable;
        data[15:8]  = cfg.reacq.window;
        data[31:16] = cfg.reacq.timeout_reacq;
      end
      default:        data = '0;
    endcase
    return data;
  endfunction

  // CONFIGURATION WRITE
  // The data is the whole register after byte-lane merging, so every field is rewritten.
  function automatic cfg_set_t cfg_write(cfg_set_t cfg, logic [ApbAddrWidth-1:0] addr,
                                         logic [RegWidth-1:0] data);
    cfg_set_t next;
    next = cfg;
    unique case (addr)
      RegFeIfWord: next.frontend.if_word = data;
      RegFeAgc: begin
        next.frontend.agc_ref   = data[15:0];
        next.frontend.agc_shift = data[19:16];
      end
      RegFeVga: begin
        next.frontend.vga_init   = data[7:0];
        next.frontend.vga_freeze = data[8];
      end
      RegFeSettle: next.frontend.settle_len = data[15:0];

      RegCgChipRateLow:  next.codegen.chip_rate[31:0] = data;
      RegCgChipRateHigh: next.codegen.chip_rate[47:32] = data[15:0];
      RegCgLfsr1Taps:    next.codegen.lfsr1_taps = data[19:0];
      RegCgLfsr1Init:    next.codegen.lfsr1_init = data[19:0];
      RegCgLfsr2Taps:    next.codegen.lfsr2_taps = data[19:0];
      RegCgLfsr2Init:    next.codegen.lfsr2_init = data[19:0];
      RegCgCode: begin
        next.codegen.lfsr1_len = data[4:0];
        next.codegen.lfsr2_len = data[12:8];
        next.codegen.gold      = data[16];
      end
      RegCgPeriod:       next.codegen.period = data[19:0];

      RegAcqSegment: begin
        next.acq.seg_len   = data[6:0];
        next.acq.dwell_len = data[31:16];
      end
      RegAcqVerify: begin
        next.acq.verify_a      = data[3:0];
        next.acq.verify_b      = data[7:4];
        next.acq.holdin_misses = data[23:16];
      end
      RegAcqShift: begin
        next.acq.energy_shift = data[4:0];
        next.acq.input_shift  = data[11:8];
        next.acq.floor_shift  = data[19:16];
      end
      RegAcqThreshMult:  next.acq.thresh_mult = data[23:0];
      RegAcqBinStepLow:  next.acq.bin_step[31:0] = data;
      RegAcqBinStepHigh: next.acq.bin_step[35:32] = data[3:0];
      RegAcqBins: begin
        next.acq.bin_count   = data[5:0];
        next.acq.code_blocks = data[17:8];
      end
      RegAcqHoldin: begin
        next.acq.holdin_mult  = data[15:0];
        next.acq.holdin_shift = data[19:16];
      end

      RegDllGain: begin
        next.dll.pull_kp_shift  = data[4:0];
        next.dll.pull_wide      = data[6:5];
        next.dll.pull_ki_shift  = data[12:8];
        next.dll.track_kp_shift = data[20:16];
        next.dll.track_ki_shift = data[28:24];
      end
      RegDllSettle: begin
        next.dll.settle_len    = data[7:0];
        next.dll.settle_thresh = data[31:16];
      end
      RegDllAidRatio:  next.dll.aid_ratio = data[23:0];
      RegDllCorrShift: next.dll.corr_shift = data[3:0];

      RegCrSweepLow:  next.carrier.sweep_low = data;
      RegCrSweepHigh: next.carrier.sweep_high = data;
      RegCrSweepStep: next.carrier.sweep_step = data[23:0];
      RegCrPullK1:    {next.carrier.pull_k1_shift, next.carrier.pull_k1} = data[21:0];
      RegCrPullK2:    {next.carrier.pull_k2_shift, next.carrier.pull_k2} = data[21:0];
      RegCrTrackK1:   {next.carrier.track_k1_shift, next.carrier.track_k1} = data[21:0];
      RegCrTrackK2:   {next.carrier.track_k2_shift, next.carrier.track_k2} = data[21:0];
      RegCrTrackK3:   {next.carrier.track_k3_shift, next.carrier.track_k3} = data[21:0];
      RegCrArm:       {next.carrier.arm_shift, next.carrier.arm_ref} = data[20:0];
      RegCrCoherent: begin
        next.carrier.coh_ref        = data[15:0];
        next.carrier.agc_fast_shift = data[20:16];
        next.carrier.agc_slow_shift = data[28:24];
      end
      RegCrLockLen: begin
        next.carrier.prelock_len = data[11:0];
        next.carrier.verify_len  = data[31:16];
      end
      RegCrLockFrac: begin
        next.carrier.prelock_frac   = data[7:0];
        next.carrier.lock_frac      = data[15:8];
        next.carrier.falselock_frac = data[23:16];
      end
      RegCrSettle:    {next.carrier.skip_len, next.carrier.settle_len} = data;

      RegSsHsymRate: next.symsync.hsym_rate = data;
      RegSsLoopGain: begin
        next.symsync.timing_kp_shift = data[4:0];
        next.symsync.timing_ki_shift = data[12:8];
        next.symsync.dttl_kp_shift   = data[20:16];
        next.symsync.dttl_ki_shift   = data[28:24];
      end
      RegSsDttl: begin
        next.symsync.dttl_window = data[1:0];
        next.symsync.arm_shift   = data[11:8];
      end
      RegSsSettle: {next.symsync.settle_thresh, next.symsync.settle_len} = data;
      RegSsScan: begin
        next.symsync.scan_len    = data[11:0];
        next.symsync.notrans_len = data[31:16];
      end
      RegSsLock: {next.symsync.lock_shift, next.symsync.lock_thresh} = data[19:0];
      RegSsAmbiguity: begin
        next.symsync.ambig_len    = data[11:0];
        next.symsync.ambig_margin = data[23:16];
      end
      RegSsAmplitude: begin
        next.symsync.amp_ref   = data[7:0];
        next.symsync.amp_shift = data[11:8];
      end

      RegSupTimeout0: {next.supervisor.timeout_pullin, next.supervisor.timeout_agc} = data;
      RegSupTimeout1: {next.supervisor.timeout_cverify, next.supervisor.timeout_sweep} = data;
      RegSupTimeout2: {next.supervisor.timeout_symsync, next.supervisor.timeout_ctrack} = data;
      RegSupDropout: begin
        next.supervisor.eval_len      = data[15:0];
        next.supervisor.dropout_count = data[23:16];
      end
      RegSupReacq: begin
        next.reacq.enable        = data[0];
        next.reacq.window        = data[15:8];
        next.reacq.timeout_reacq = data[31:16];
      end
      default:        next = cfg;
    endcase
    return next;
  endfunction

  // STRUCTURAL FIELDS
  // Only these fields make an apply outside IDLE fail.
  function automatic cfg_set_t structural_mask();
    cfg_set_t mask;
    mask                   = '0;
    mask.codegen           = '1;
    mask.symsync.hsym_rate = '1;
    mask.acq.seg_len       = '1;
    mask.acq.dwell_len     = '1;
    mask.acq.verify_a      = '1;
    mask.acq.verify_b      = '1;
    mask.acq.code_blocks   = '1;
    return mask;
  endfunction

  localparam cfg_set_t StructuralMask = structural_mask();

  function automatic logic cfg_structural_differs(cfg_set_t shadow, cfg_set_t active);
    return |((shadow ^ active) & StructuralMask);
  endfunction

  // STATUS SNAPSHOT READ
  function automatic logic status_mapped(logic [ApbAddrWidth-1:0] addr);
    unique case (addr)
      RegFeStatus, RegFeDigitalGain, RegCgChip, RegCgRateLow, RegCgRateHigh,
      RegAcqPeakIndex, RegAcqPeakEnergy, RegAcqNoiseFloor, RegAcqThreshold, RegAcqCrossCount,
      RegAcqCounts, RegDllDiscriminator, RegDllIntegratorLow, RegDllIntegratorHigh,
      RegCrDoppler, RegCrLock, RegCrArmGain, RegSsGain, RegSsTiming, RegSsTransitions,
      RegTlmRatio, RegTlmDoppler, RegTlmCodePhase, RegAcqRestarts:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [RegWidth-1:0] status_read(status_set_t status,
                                                      logic [ApbAddrWidth-1:0] addr);
    logic [RegWidth-1:0] data;
    data = '0;
    unique case (addr)
      RegFeStatus: data[23:0] = {status.frontend.vga_gain, status.frontend.level};
      RegFeDigitalGain: data[15:0] = status.frontend.digital_gain;
      RegCgChip: data[19:0] = status.codegen.code_chip;
      RegCgRateLow: data = status.codegen.rate_offset[31:0];
      RegCgRateHigh: data[3:0] = status.codegen.rate_offset[35:32];
      RegAcqPeakIndex: begin
        data[11:0]  = status.acq.peak_index;
        data[21:16] = status.acq.bin;
      end
      RegAcqPeakEnergy: data = status.acq.peak_energy;
      RegAcqNoiseFloor: data = status.acq.noise_floor;
      RegAcqThreshold: data = status.acq.threshold;
      RegAcqCrossCount: data[12:0] = status.acq.cross_count;
      RegAcqCounts: data = {status.acq.detect_count, status.acq.dwell_count};
      RegDllDiscriminator: data[15:0] = status.dll.discriminator;
      RegDllIntegratorLow: data = status.dll.integrator[31:0];
      RegDllIntegratorHigh: data[3:0] = status.dll.integrator[35:32];
      RegCrDoppler: data = status.carrier.doppler;
      RegCrLock: data[23:0] = {status.carrier.falselock_count, status.carrier.lock_metric};
      RegCrArmGain: data[15:0] = status.carrier.arm_gain;
      RegSsGain: data = {status.symsync.lock_metric, status.symsync.gain};
      RegSsTiming: data[15:0] = status.symsync.timing_error;
      RegSsTransitions: begin
        data[11:0]  = status.symsync.count_even;
        data[27:16] = status.symsync.count_odd;
        data[31]    = status.symsync.mid_parity;
      end
      RegTlmRatio: data = {status.telemetry.esn0, status.telemetry.cn0};
      RegTlmDoppler: data = status.telemetry.doppler;
      RegAcqRestarts: data[15:0] = status.acq.wrap_count;
      RegTlmCodePhase: begin
        data[HalfChipWidth-1:0] = status.telemetry.code_phase;
        data[31]                = status.telemetry.valid;
      end
      default: data = '0;
    endcase
    return data;
  endfunction

endpackage
