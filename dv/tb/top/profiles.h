#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace apd {

struct ProfileField {
  const char* name;  // REGISTER.FIELD as in the register header
  uint32_t value;
};

// 60 dB-Hz settings of the unit notes for 216 ksym/s and 3.08 Mchip/s. The
// strong-signal tests program every field from here, so they do not depend on
// the register reset values.
inline const std::vector<ProfileField>& strong_signal_profile() {
  static const std::vector<ProfileField> table = {
      // Front end
      {"FE_IF_WORD.IF_WORD", 0x3D70A3D7u},
      {"FE_AGC.AGC_REF", 0x280u},
      {"FE_AGC.AGC_SHIFT", 0x2u},
      {"FE_VGA.VGA_INIT", 0x80u},
      {"FE_VGA.VGA_FREEZE", 0x0u},
      {"FE_SETTLE.SETTLE_LEN", 0x800u},

      // Code generator
      {"CG_CHIP_RATE_LO.CHIP_RATE_LO", 0xAF3A14CFu},
      {"CG_CHIP_RATE_HI.CHIP_RATE_HI", 0x4BB1u},
      {"CG_LFSR1_TAPS.LFSR1_TAPS", 0x204u},
      {"CG_LFSR1_INIT.LFSR1_INIT", 0x3FFu},
      {"CG_LFSR2_TAPS.LFSR2_TAPS", 0x3A6u},
      {"CG_LFSR2_INIT.LFSR2_INIT", 0x3FFu},
      {"CG_CODE.LFSR1_LEN", 0x9u},
      {"CG_CODE.LFSR2_LEN", 0x9u},
      {"CG_CODE.GOLD", 0x1u},
      {"CG_PERIOD.PERIOD", 0x3FFu},

      // Acquisition
      {"ACQ_SEGMENT.SEG_LEN", 0x30u},
      {"ACQ_SEGMENT.DWELL_LEN", 0x100u},
      {"ACQ_VERIFY.VERIFY_A", 0x2u},
      {"ACQ_VERIFY.VERIFY_B", 0x3u},
      {"ACQ_VERIFY.HOLDIN_MISSES", 0x4u},
      {"ACQ_SHIFT.ENERGY_SHIFT", 0x0u},
      {"ACQ_SHIFT.INPUT_SHIFT", 0x7u},
      {"ACQ_SHIFT.FLOOR_SHIFT", 0x3u},
      {"ACQ_THRESH_MULT.THRESH_MULT", 0x15621u},
      {"ACQ_BIN_STEP_LO.BIN_STEP_LO", 0x0u},
      {"ACQ_BIN_STEP_HI.BIN_STEP_HI", 0x0u},
      {"ACQ_BINS.BIN_COUNT", 0x1u},
      {"ACQ_BINS.CODE_BLOCKS", 0x1u},
      {"ACQ_HOLDIN.HOLDIN_MULT", 0x140u},
      {"ACQ_HOLDIN.HOLDIN_SHIFT", 0xAu},

      // Code loop
      {"DLL_GAIN.PULL_KP_SHIFT", 0x1Du},
      {"DLL_GAIN.PULL_WIDE", 0x3u},
      {"DLL_GAIN.PULL_KI_SHIFT", 0xFu},
      {"DLL_GAIN.TRACK_KP_SHIFT", 0x1Au},
      {"DLL_GAIN.TRACK_KI_SHIFT", 0x8u},
      {"DLL_SETTLE.SETTLE_LEN", 0x40u},
      {"DLL_SETTLE.SETTLE_THRESH", 0x1000u},
      {"DLL_AID_RATIO.AID_RATIO", 0xC03D3u},
      {"DLL_CORR_SHIFT.CORR_SHIFT", 0x0u},

      // Carrier recovery
      {"CR_SWEEP_LOW.SWEEP_LOW", 0xFFFF36ACu},
      {"CR_SWEEP_HIGH.SWEEP_HIGH", 0xC954u},
      {"CR_SWEEP_STEP.SWEEP_STEP", 0x394u},
      {"CR_PULL_K1.PULL_K1", 0xECB0u},
      {"CR_PULL_K1.PULL_K1_SHIFT", 0x9u},
      {"CR_PULL_K2.PULL_K2", 0x8C43u},
      {"CR_PULL_K2.PULL_K2_SHIFT", 0x10u},
      {"CR_TRACK_K1.TRACK_K1", 0xB506u},
      {"CR_TRACK_K1.TRACK_K1_SHIFT", 0xAu},
      {"CR_TRACK_K2.TRACK_K2", 0x7D59u},
      {"CR_TRACK_K2.TRACK_K2_SHIFT", 0x14u},
      {"CR_TRACK_K3.TRACK_K3", 0xAC27u},
      {"CR_TRACK_K3.TRACK_K3_SHIFT", 0x1Eu},
      {"CR_ARM.ARM_REF", 0x2000u},
      {"CR_ARM.ARM_SHIFT", 0x3u},
      {"CR_COHERENT.COH_REF", 0x455u},
      {"CR_COHERENT.AGC_FAST_SHIFT", 0x8u},
      {"CR_COHERENT.AGC_SLOW_SHIFT", 0xBu},
      {"CR_LOCK_LEN.PRELOCK_LEN", 0x100u},
      {"CR_LOCK_LEN.VERIFY_LEN", 0x400u},
      {"CR_LOCK_FRAC.PRELOCK_FRAC", 0x4Du},
      {"CR_LOCK_FRAC.LOCK_FRAC", 0x4Du},
      {"CR_LOCK_FRAC.FALSELOCK_FRAC", 0x40u},
      {"CR_SETTLE.SETTLE_LEN", 0x800u},
      {"CR_SETTLE.SKIP_LEN", 0x1C20u},

      // Symbol synchronizer
      {"SS_HSYM_RATE.HSYM_RATE", 0x54EF45Au},
      {"SS_LOOP_GAIN.TIMING_KP_SHIFT", 0xEu},
      {"SS_LOOP_GAIN.TIMING_KI_SHIFT", 0x18u},
      {"SS_LOOP_GAIN.DTTL_KP_SHIFT", 0x5u},
      {"SS_LOOP_GAIN.DTTL_KI_SHIFT", 0xEu},
      {"SS_DTTL.DTTL_WINDOW", 0x2u},
      {"SS_DTTL.ARM_SHIFT", 0x4u},
      {"SS_SETTLE.SETTLE_LEN", 0x200u},
      {"SS_SETTLE.SETTLE_THRESH", 0x2A8Au},
      {"SS_SCAN.SCAN_LEN", 0x40u},
      {"SS_SCAN.NOTRANS_LEN", 0x200u},
      {"SS_LOCK.LOCK_THRESH", 0x10u},
      {"SS_LOCK.LOCK_SHIFT", 0x8u},
      {"SS_AMBIGUITY.AMBIG_LEN", 0x40u},
      {"SS_AMBIGUITY.AMBIG_MARGIN", 0x10u},
      {"SS_AMPLITUDE.AMP_REF", 0x10u},
      {"SS_AMPLITUDE.AMP_SHIFT", 0x3u},

      // Supervisor
      {"SUP_TIMEOUT0.TIMEOUT_AGC", 0x40u},
      {"SUP_TIMEOUT0.TIMEOUT_PULLIN", 0x400u},
      {"SUP_TIMEOUT1.TIMEOUT_SWEEP", 0x4000u},
      {"SUP_TIMEOUT1.TIMEOUT_CVERIFY", 0x100u},
      {"SUP_TIMEOUT2.TIMEOUT_CTRACK", 0x200u},
      {"SUP_TIMEOUT2.TIMEOUT_SYMSYNC", 0x400u},
      {"SUP_DROPOUT.EVAL_LEN", 0x1B0u},
      {"SUP_DROPOUT.DROPOUT_COUNT", 0x4u},
  };
  return table;
}

// Base register set by name. "reset" and an empty name keep the reset values
// of the register header and return an empty set; an unknown name gives null.
inline const std::vector<ProfileField>* settings_profile(const std::string& name) {
  static const std::vector<ProfileField> none;
  if (name.empty() || name == "reset") return &none;
  if (name == "strong_signal") return &strong_signal_profile();
  return nullptr;
}

}  // namespace apd
