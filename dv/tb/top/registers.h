#pragma once

#include <cstdint>
#include <string>
#include <vector>

extern "C" {
#include "apd_regs.h"
}

namespace apd {

struct ConfigRegister {
  const char* name;
  uint32_t address;  // shadow set
  uint32_t reset;
  uint32_t writable;
  uint32_t structural;
};

struct ConfigField {
  const char* name;  // REGISTER.FIELD as in the register header
  uint32_t address;
  uint32_t mask;
};

#define APD_CONFIG_ROW(reg) {#reg + 4, reg, reg##_RESET, reg##_WRITABLE, reg##_STRUCTURAL},

inline const std::vector<ConfigRegister>& config_registers() {
  static const std::vector<ConfigRegister> table = {APD_CONFIG_REGISTERS(APD_CONFIG_ROW)};
  return table;
}

#define FIELD(reg, field) {#reg "." #field, APD_##reg, APD_##reg##_##field##_MASK},

inline const std::vector<ConfigField>& config_fields() {
  static const std::vector<ConfigField> table = {
      FIELD(FE_IF_WORD, IF_WORD)
      FIELD(FE_AGC, AGC_REF)
      FIELD(FE_AGC, AGC_SHIFT)
      FIELD(FE_VGA, VGA_INIT)
      FIELD(FE_VGA, VGA_FREEZE)
      FIELD(FE_SETTLE, SETTLE_LEN)
      FIELD(CG_CHIP_RATE_LO, CHIP_RATE_LO)
      FIELD(CG_CHIP_RATE_HI, CHIP_RATE_HI)
      FIELD(CG_LFSR1_TAPS, LFSR1_TAPS)
      FIELD(CG_LFSR1_INIT, LFSR1_INIT)
      FIELD(CG_LFSR2_TAPS, LFSR2_TAPS)
      FIELD(CG_LFSR2_INIT, LFSR2_INIT)
      FIELD(CG_CODE, LFSR1_LEN)
      FIELD(CG_CODE, LFSR2_LEN)
      FIELD(CG_CODE, GOLD)
      FIELD(CG_PERIOD, PERIOD)
      FIELD(ACQ_SEGMENT, SEG_LEN)
      FIELD(ACQ_SEGMENT, DWELL_LEN)
      FIELD(ACQ_VERIFY, VERIFY_A)
      FIELD(ACQ_VERIFY, VERIFY_B)
      FIELD(ACQ_VERIFY, HOLDIN_MISSES)
      FIELD(ACQ_SHIFT, ENERGY_SHIFT)
      FIELD(ACQ_SHIFT, INPUT_SHIFT)
      FIELD(ACQ_SHIFT, FLOOR_SHIFT)
      FIELD(ACQ_THRESH_MULT, THRESH_MULT)
      FIELD(ACQ_BIN_STEP_LO, BIN_STEP_LO)
      FIELD(ACQ_BIN_STEP_HI, BIN_STEP_HI)
      FIELD(ACQ_BINS, BIN_COUNT)
      FIELD(ACQ_BINS, CODE_BLOCKS)
      FIELD(ACQ_HOLDIN, HOLDIN_MULT)
      FIELD(ACQ_HOLDIN, HOLDIN_SHIFT)
      FIELD(DLL_GAIN, PULL_KP_SHIFT)
      FIELD(DLL_GAIN, PULL_WIDE)
      FIELD(DLL_GAIN, PULL_KI_SHIFT)
      FIELD(DLL_GAIN, TRACK_KP_SHIFT)
      FIELD(DLL_GAIN, TRACK_KI_SHIFT)
      FIELD(DLL_SETTLE, SETTLE_LEN)
      FIELD(DLL_SETTLE, SETTLE_THRESH)
      FIELD(DLL_AID_RATIO, AID_RATIO)
      FIELD(DLL_CORR_SHIFT, CORR_SHIFT)
      FIELD(CR_SWEEP_LOW, SWEEP_LOW)
      FIELD(CR_SWEEP_HIGH, SWEEP_HIGH)
      FIELD(CR_SWEEP_STEP, SWEEP_STEP)
      FIELD(CR_PULL_K1, PULL_K1)
      FIELD(CR_PULL_K1, PULL_K1_SHIFT)
      FIELD(CR_PULL_K2, PULL_K2)
      FIELD(CR_PULL_K2, PULL_K2_SHIFT)
      FIELD(CR_TRACK_K1, TRACK_K1)
      FIELD(CR_TRACK_K1, TRACK_K1_SHIFT)
      FIELD(CR_TRACK_K2, TRACK_K2)
      FIELD(CR_TRACK_K2, TRACK_K2_SHIFT)
      FIELD(CR_TRACK_K3, TRACK_K3)
      FIELD(CR_TRACK_K3, TRACK_K3_SHIFT)
      FIELD(CR_ARM, GAIN_VALUE)
      FIELD(CR_ARM, ARM_REF)
      FIELD(CR_ARM, ARM_SHIFT)
      FIELD(CR_COHERENT, COH_REF)
      FIELD(CR_COHERENT, AGC_FAST_SHIFT)
      FIELD(CR_COHERENT, AGC_SLOW_SHIFT)
      FIELD(CR_LOCK_LEN, PRELOCK_LEN)
      FIELD(CR_LOCK_LEN, VERIFY_LEN)
      FIELD(CR_LOCK_FRAC, PRELOCK_FRAC)
      FIELD(CR_LOCK_FRAC, LOCK_FRAC)
      FIELD(CR_LOCK_FRAC, FALSELOCK_FRAC)
      FIELD(CR_SETTLE, SETTLE_LEN)
      FIELD(CR_SETTLE, SKIP_LEN)
      FIELD(SS_HSYM_RATE, HSYM_RATE)
      FIELD(SS_LOOP_GAIN, TIMING_KP_SHIFT)
      FIELD(SS_LOOP_GAIN, TIMING_KI_SHIFT)
      FIELD(SS_LOOP_GAIN, DTTL_KP_SHIFT)
      FIELD(SS_LOOP_GAIN, DTTL_KI_SHIFT)
      FIELD(SS_DTTL, DTTL_WINDOW)
      FIELD(SS_DTTL, ARM_SHIFT)
      FIELD(SS_SETTLE, SETTLE_LEN)
      FIELD(SS_SETTLE, SETTLE_THRESH)
      FIELD(SS_SCAN, SCAN_LEN)
      FIELD(SS_SCAN, NOTRANS_LEN)
      FIELD(SS_LOCK, LOCK_THRESH)
      FIELD(SS_LOCK, LOCK_SHIFT)
      FIELD(SS_AMBIGUITY, AMBIG_LEN)
      FIELD(SS_AMBIGUITY, AMBIG_MARGIN)
      FIELD(SS_AMPLITUDE, AMP_REF)
      FIELD(SS_AMPLITUDE, AMP_SHIFT)
      FIELD(SUP_TIMEOUT0, TIMEOUT_AGC)
      FIELD(SUP_TIMEOUT0, TIMEOUT_PULLIN)
      FIELD(SUP_TIMEOUT1, TIMEOUT_SWEEP)
      FIELD(SUP_TIMEOUT1, TIMEOUT_CVERIFY)
      FIELD(SUP_TIMEOUT2, TIMEOUT_CTRACK)
      FIELD(SUP_TIMEOUT2, TIMEOUT_SYMSYNC)
      FIELD(SUP_DROPOUT, EVAL_LEN)
      FIELD(SUP_DROPOUT, DROPOUT_COUNT)
  };
  return table;
}

#undef FIELD
#undef APD_CONFIG_ROW

#define APD_STATUS_ROW(reg) {#reg + 4, reg},

struct StatusRegister {
  const char* name;
  uint32_t address;
};

inline const std::vector<StatusRegister>& status_registers() {
  static const std::vector<StatusRegister> table = {APD_STATUS_REGISTERS(APD_STATUS_ROW)};
  return table;
}

#undef APD_STATUS_ROW

inline const ConfigField* find_field(const std::string& name) {
  for (const ConfigField& field : config_fields()) {
    if (name == field.name) return &field;
  }
  return nullptr;
}

inline uint32_t field_shift(uint32_t mask) { return static_cast<uint32_t>(__builtin_ctz(mask)); }

inline uint32_t field_get(uint32_t word, uint32_t mask) { return (word & mask) >> field_shift(mask); }

inline uint32_t field_put(uint32_t word, uint32_t mask, uint64_t value) {
  return (word & ~mask) | ((static_cast<uint32_t>(value) << field_shift(mask)) & mask);
}

}  // namespace apd
