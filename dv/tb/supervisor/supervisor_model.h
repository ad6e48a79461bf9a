#pragma once

#include <cstdint>

namespace apd {

enum RxState : int {
  kIdle = 0,
  kAgcSettle,
  kPnSearch,
  kPnVerify,
  kCodePullin,
  kCarrierSweep,
  kCarrierVerify,
  kCarrierTrack,
  kSymbolSync,
  kDataValid,
};

const char* state_name(int state);

struct SupervisorEvents {
  bool agc_settled = false;
  bool acq_detect = false;
  bool acq_verified = false;
  bool acq_verify_fail = false;
  bool acq_search_wrap = false;
  bool pn_lock = false;
  bool pn_miss = false;
  bool code_settled = false;
  bool timing_settled = false;
  bool timing_no_transition = false;
  bool carrier_prelock = false;
  bool carrier_lock = false;
  bool carrier_settled = false;
  bool symbol_lock = false;
  bool ambiguity_resolved = false;

  // Packed as events_t, first field in the top bit
  uint32_t packed() const;
};

struct SupervisorConfig {
  uint32_t timeout_agc = 0;
  uint32_t timeout_pullin = 0;
  uint32_t timeout_sweep = 0;
  uint32_t timeout_cverify = 0;
  uint32_t timeout_ctrack = 0;
  uint32_t timeout_symsync = 0;
  uint32_t eval_len = 1;
  uint32_t dropout_count = 1;
  bool reacq_enable = false;
  uint32_t reacq_window = 0;
  uint32_t timeout_reacq = 0;
};

struct SupervisorInputs {
  bool enable = false;
  SupervisorEvents events;
  bool hsym = false;
  uint32_t doppler = 0;
};

// Registered outputs, as seen in the cycle before a clock edge
struct SupervisorOutputs {
  int state = kIdle;
  bool entry = true;
  bool dttl_restart = false;
  bool fast_reacq = false;
  bool locks_held = false;
  bool coast = false;
  uint32_t window = 0;
  uint32_t stored_doppler = 0;
  bool dropout = false;
  bool timeout = false;
  bool notrans = false;
};

// Transaction-level receive-state machine written from doc/supervisor.rst
class SupervisorModel {
 public:
  explicit SupervisorModel(int prescale_log2 = 16)
      : prescale_(1ull << prescale_log2), holdoff_length_(prescale_ << 10),
        age_limit_((prescale_ << 16) - 1) {}

  void reset();
  // Outputs after the next clock edge for the inputs of this cycle
  void step(const SupervisorInputs& inputs, const SupervisorConfig& config);
  SupervisorOutputs outputs(const SupervisorConfig& config) const;

  // Transition log of the last step
  bool last_timeout_reentry() const { return last_reentry_; }

 private:
  // One dropout watchdog per lock
  struct Watch {
    uint32_t strobes = 0;  // strobes in the current interval
    bool seen = false;
    uint32_t missing = 0;  // consecutive missing intervals
    bool update(bool watching, bool lock, bool strobe, const SupervisorConfig& config);
  };

  uint32_t timeout_limit(const SupervisorConfig& config) const;

  uint64_t prescale_;
  uint64_t holdoff_length_;  // cycles of the miss hold-off
  uint64_t age_limit_;       // saturation of the store age
  int state_ = kIdle;
  bool entry_ = true;
  bool dttl_restart_ = false;
  bool dropout_ = false;
  bool timeout_ = false;
  bool notrans_ = false;
  bool fast_ = false;
  bool stored_ = false;
  uint32_t stored_doppler_ = 0;
  uint64_t age_ = 0;
  bool locks_held_ = false;
  uint64_t holdoff_left_ = 0;  // cycles of hold-off still to run
  uint64_t cycles_in_state_ = 0;
  Watch pn_;
  Watch carrier_;
  Watch symbol_;
  bool last_reentry_ = false;
};

}  // namespace apd
