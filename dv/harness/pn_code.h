#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace apd {

class CaseFile;

// Fibonacci LFSR of 2 to 20 stages. State bit k-1 holds stage k. Each step
// the output is stage n, stages move up by one, and stage 1 takes the parity
// of the stages whose taps bit is set (taps bit k-1 stands for x^k).
class Lfsr {
 public:
  Lfsr() = default;
  Lfsr(unsigned stages, uint32_t taps, uint32_t init) { configure(stages, taps, init); }

  void configure(unsigned stages, uint32_t taps, uint32_t init);
  void restart() { state_ = init_; }
  uint32_t state() const { return state_; }
  unsigned output() const { return (state_ >> (stages_ - 1)) & 1u; }

  unsigned step() {
    const unsigned out = output();
    const unsigned feedback = __builtin_parity(state_ & taps_);
    state_ = ((state_ << 1) | feedback) & mask_;
    return out;
  }

 private:
  unsigned stages_ = 2;
  uint32_t taps_ = 0;
  uint32_t init_ = 1;
  uint32_t mask_ = 3;
  uint32_t state_ = 1;
};

// One period of a spreading code, one entry (0 or 1) per chip
struct CodeSpec {
  unsigned lfsr1_stages = 10;
  uint32_t lfsr1_taps = 0;
  uint32_t lfsr1_init = 0;
  unsigned lfsr2_stages = 10;
  uint32_t lfsr2_taps = 0;
  uint32_t lfsr2_init = 0;
  bool gold = true;
  uint32_t period = 1023;

  // Keys lfsr1_stages, lfsr1_taps, lfsr1_init, likewise lfsr2_*, gold, period
  bool load(const CaseFile& file, std::string& error);
};

std::vector<uint8_t> make_code(const CodeSpec& spec);

// Period of the LFSR state sequence, or 0 if it exceeds the limit
uint64_t lfsr_period(const Lfsr& start, uint64_t limit);

}  // namespace apd
