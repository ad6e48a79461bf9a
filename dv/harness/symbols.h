#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace apd {

// Hard decision of a soft symbol carried in the low bits of a stream beat
inline uint8_t hard_decision(uint8_t beat, unsigned soft_bits = 6) {
  return static_cast<uint8_t>((beat >> (soft_bits - 1)) & 1u);
}

inline int soft_value(uint8_t beat, unsigned soft_bits = 6) {
  const int raw = beat & ((1 << soft_bits) - 1);
  return raw >= (1 << (soft_bits - 1)) ? raw - (1 << soft_bits) : raw;
}

// Received symbol i is sent symbol i + offset, inverted if the loop locked
// on the other Costas phase
struct Alignment {
  bool found = false;
  int64_t offset = 0;
  bool inverted = false;
  size_t window = 0;
  size_t agree = 0;  // matches in the window at the chosen offset and sign
};

// Tries every offset in [low, high] over window received symbols starting at
// first, and keeps the best. found requires at most max_errors mismatches
// and a runner-up that is clearly worse.
Alignment align_symbols(const std::vector<uint8_t>& received, size_t first, size_t window,
                        const std::vector<uint8_t>& sent, int64_t low, int64_t high,
                        size_t max_errors = 0);

// Mismatches of received[first, last) against sent under an alignment.
// Symbols that fall outside sent count as errors.
size_t count_symbol_errors(const std::vector<uint8_t>& received, size_t first, size_t last,
                           const std::vector<uint8_t>& sent, const Alignment& alignment);

// Fewest symbol errors over every way of matching received in order against
// sent[first_sent, first_sent + received.size() + deletions) with exactly
// that many sent symbols skipped. Returns SIZE_MAX if the range leaves sent.
size_t errors_with_deletions(const std::vector<uint8_t>& received,
                             const std::vector<uint8_t>& sent, int64_t first_sent,
                             size_t deletions, bool inverted);

}  // namespace apd
