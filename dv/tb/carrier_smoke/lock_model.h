#pragma once

#include <cstdint>

namespace apd {

struct LockSettings {
  int arm_shift;
  int arm_ref;
  int coh_ref;
  int agc_fast_shift;
  int agc_slow_shift;
  int verify_len;
  int lock_frac;       // 2^-8 units
  int falselock_frac;  // Q2.6
};

// Half-symbol arms, arm AGC and the long dumps of the lock detector. Short dumps are not modelled,
// so the bench starts each verify dump with start_verify() when preliminary lock rises.
class LockModel {
 public:
  enum class Phase { kIdle, kVerify, kSecondVerify, kMonitor };

  struct Outcome {
    bool ended = false;
    Phase phase = Phase::kIdle;  // phase of the dump that ended
    double metric = 0.0;         // 2^15 C/P before quantization, within +-32767
    double ratio = 0.0;          // C/P
    bool prelock = false;        // flags after the dump
    bool lock = false;
    bool retry = false;          // a second verify dump follows
    bool falselock = false;      // ratio passed, false-lock check failed
  };

  explicit LockModel(const LockSettings& settings) : settings_(settings) {}

  void add_prompt(int re, int im);
  Outcome update(bool coherent, bool settled);
  void start_verify();
  void restart() { phase_ = Phase::kIdle; }

  Phase phase() const { return phase_; }
  uint32_t gain_high() const { return gain_ >> 8; }

 private:
  void clear_dump();
  Outcome evaluate();

  LockSettings settings_;
  int64_t parts_[4] = {0, 0, 0, 0};  // I1, Q1, I2, Q2
  uint32_t count_ = 0;
  uint32_t last_count_ = 0;
  uint32_t gain_ = 1U << 20;  // Q4.20

  Phase phase_ = Phase::kIdle;
  int dump_updates_ = 0;
  int64_t coherent_sum_ = 0;
  int64_t total_sum_ = 0;
  int64_t turn_sum_ = 0;
  int64_t dot_sum_ = 0;
};

const char* phase_name(LockModel::Phase phase);

}  // namespace apd
