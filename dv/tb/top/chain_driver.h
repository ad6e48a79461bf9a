#pragma once

#include <cstdint>
#include <map>
#include <utility>
#include <vector>

#include "symbols.h"
#include "top_bench.h"
#include "top_tests.h"

namespace apd {

const char* state_name(unsigned state);

// Register programming, state polling and symbol capture on the full top
class ChainDriver {
 public:
  ChainDriver(TopBench& bench, const TestSetup& setup) : bench_(bench), setup_(setup) {
    bench_.set_monitor(&ChainDriver::monitor, this);
  }

  // Words of every configuration register for this setup
  std::map<uint32_t, uint32_t> design_words() const;

  // Writes the shadow set, applies it and checks the active set
  bool program();
  void enable(bool on);

  // Applies the fields of a case file on top of the active set. Every field
  // must be a run-time one, since this runs outside IDLE.
  bool apply_runtime(const CaseFile& fields);
  uint32_t control() const { return control_; }

  unsigned state();
  // Polls RX_STATE until it reads target; logs every state change
  bool wait_for_state(unsigned target, uint64_t budget);

  // Every state change seen by wait_for_state, as the cycle of the read and the new state
  const std::vector<std::pair<uint64_t, unsigned>>& state_changes() const { return changes_; }

  // Runs until count more beats have been taken, polling the state
  bool collect(size_t count, uint64_t budget, bool require_data_valid = true);

  // As collect, and on failure checks the symbols that did arrive
  bool collect_checked(size_t count, uint64_t budget, const char* label);

  // Hard decisions of the beats taken so far, and the sent symbol in
  // progress when each was taken
  const std::vector<uint8_t>& decisions() const { return decisions_; }
  const std::vector<uint64_t>& sent_at_beat() const { return sent_at_beat_; }
  void forget_beats();

  // Aligns the beats in [first, first + window) against the sent symbols
  Alignment align(size_t first, size_t window);

  // Checks the soft symbols of [first, last) against the sent data
  bool check_symbols(size_t first, size_t last, const char* label);

  // Lag of each beat behind the end of its sent symbol, in blocks of 100
  void print_timing(size_t first, size_t last, const Alignment& alignment);

  // Latches the status snapshot and reads CR_DOPPLER
  int32_t doppler_word();

  // Clears every pending interrupt cause
  void clear_causes();

  // Prints a snapshot of every unit status register and the live levels
  void print_status();
  void set_verbose(bool on) { verbose_ = on; }
  void trace_dwells();

 private:
  void record_beats();
  static void monitor(TopBench&, void* self) { static_cast<ChainDriver*>(self)->record_beats(); }

  TopBench& bench_;
  const TestSetup& setup_;
  uint32_t control_ = 0;
  unsigned last_state_ = 0xff;
  std::vector<std::pair<uint64_t, unsigned>> changes_;
  std::vector<uint8_t> decisions_;
  std::vector<int> soft_values_;
  std::vector<uint64_t> sent_at_beat_;
  std::vector<double> position_at_beat_;
  size_t beats_seen_ = 0;
  bool verbose_ = false;
  uint32_t last_dwell_counts_ = 0;
};

}  // namespace apd
