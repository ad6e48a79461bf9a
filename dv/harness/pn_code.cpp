#include "pn_code.h"

#include "options.h"

namespace apd {

void Lfsr::configure(unsigned stages, uint32_t taps, uint32_t init) {
  stages_ = stages < 2 ? 2 : (stages > 20 ? 20 : stages);
  mask_ = (1u << stages_) - 1u;
  taps_ = taps & mask_;
  init_ = init & mask_;
  state_ = init_;
}

bool CodeSpec::load(const CaseFile& file, std::string& error) {
  static const char* const keys[] = {"lfsr1_stages", "lfsr1_taps", "lfsr1_init", "lfsr2_stages",
                                     "lfsr2_taps",   "lfsr2_init", "gold",       "period"};
  for (const char* key : keys) {
    if (!file.has(key)) {
      error = std::string("code case file ") + file.path() + " lacks " + key;
      return false;
    }
  }
  lfsr1_stages = static_cast<unsigned>(file.unsigned_value("lfsr1_stages", 0));
  lfsr1_taps = static_cast<uint32_t>(file.unsigned_value("lfsr1_taps", 0));
  lfsr1_init = static_cast<uint32_t>(file.unsigned_value("lfsr1_init", 0));
  lfsr2_stages = static_cast<unsigned>(file.unsigned_value("lfsr2_stages", 0));
  lfsr2_taps = static_cast<uint32_t>(file.unsigned_value("lfsr2_taps", 0));
  lfsr2_init = static_cast<uint32_t>(file.unsigned_value("lfsr2_init", 0));
  gold = file.unsigned_value("gold", 0) != 0;
  period = static_cast<uint32_t>(file.unsigned_value("period", 0));
  if (lfsr1_stages < 2 || lfsr1_stages > 20 || lfsr2_stages < 2 || lfsr2_stages > 20) {
    error = "LFSR stage count outside 2 to 20";
    return false;
  }
  if (period == 0 || period > (1u << 20) - 1) {
    error = "code period outside 1 to 2^20-1";
    return false;
  }
  return true;
}

std::vector<uint8_t> make_code(const CodeSpec& spec) {
  Lfsr first(spec.lfsr1_stages, spec.lfsr1_taps, spec.lfsr1_init);
  Lfsr second(spec.lfsr2_stages, spec.lfsr2_taps, spec.lfsr2_init);
  std::vector<uint8_t> chips(spec.period);
  for (uint32_t chip = 0; chip < spec.period; ++chip) {
    const unsigned one = first.step();
    const unsigned two = second.step();
    chips[chip] = static_cast<uint8_t>(spec.gold ? (one ^ two) : one);
  }
  return chips;
}

uint64_t lfsr_period(const Lfsr& start, uint64_t limit) {
  Lfsr walker = start;
  const uint32_t first = walker.state();
  for (uint64_t count = 1; count <= limit; ++count) {
    walker.step();
    if (walker.state() == first) return count;
  }
  return 0;
}

}  // namespace apd
