#pragma once

#include <cstdint>
#include <vector>

#include "rng.h"

namespace apd {

// AXI4-Stream sink on the axis_* pins with seeded random backpressure. It
// also checks that a pending beat keeps TVALID and TDATA until taken.
template <class Dut>
class AxisSink {
 public:
  AxisSink(Dut& dut, uint64_t seed, double ready_probability = 1.0)
      : dut_(dut), rng_(seed, "axis.ready"), ready_probability_(ready_probability) {}

  void set_ready_probability(double probability) { ready_probability_ = probability; }
  double ready_probability() const { return ready_probability_; }

  // Holds TREADY low whatever the probability
  void stall(bool on) { stalled_ = on; }

  void drive() {
    ready_ = !stalled_ && (ready_probability_ >= 1.0 || rng_.chance(ready_probability_));
    dut_.axis_tready = ready_ ? 1 : 0;
  }

  // Returns true in the cycle a beat is taken
  bool sample(uint64_t cycle) {
    const bool valid = dut_.axis_tvalid != 0;
    const uint8_t data = static_cast<uint8_t>(dut_.axis_tdata);
    if (pending_) {
      if (!valid) {
        if (valid_dropped_ == 0) first_drop_cycle_ = cycle;
        ++valid_dropped_;
      }
      else if (data != pending_data_) ++data_changed_;
    }
    if (valid && ready_) {
      beats_.push_back(data);
      beat_cycles_.push_back(cycle);
      pending_ = false;
      return true;
    }
    pending_ = valid;
    pending_data_ = data;
    return false;
  }

  // Forgets a pending beat, for use across a reset
  void forget() { pending_ = false; }

  const std::vector<uint8_t>& beats() const { return beats_; }
  const std::vector<uint64_t>& beat_cycles() const { return beat_cycles_; }
  void clear() {
    beats_.clear();
    beat_cycles_.clear();
  }

  uint64_t valid_dropped() const { return valid_dropped_; }
  uint64_t first_drop_cycle() const { return first_drop_cycle_; }
  uint64_t data_changed() const { return data_changed_; }

 private:
  Dut& dut_;
  Rng rng_;
  double ready_probability_;
  bool stalled_ = false;
  bool ready_ = false;
  bool pending_ = false;
  uint8_t pending_data_ = 0;
  uint64_t valid_dropped_ = 0;
  uint64_t first_drop_cycle_ = 0;
  uint64_t data_changed_ = 0;
  std::vector<uint8_t> beats_;
  std::vector<uint64_t> beat_cycles_;
};

}  // namespace apd
