#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace apd {

// Linear recurrence a[t+n] = XOR of a[t+k] over the set bits k of feedback (0 <= k < n).
// Its characteristic polynomial is x^n + sum(x^k), so a primitive polynomial gives a
// maximal-length sequence. The first n outputs are the initial values.
class RecurrenceSequence {
 public:
  RecurrenceSequence(int stages, uint32_t feedback, uint32_t initial)
      : stages_(stages), feedback_(feedback), window_(initial & ((1u << stages) - 1)) {}

  int output() const { return window_ & 1; }

  void step() {
    const uint32_t incoming = __builtin_parity(window_ & feedback_);
    window_ = (window_ >> 1) | (incoming << (stages_ - 1));
  }

 private:
  int stages_;
  uint32_t feedback_;
  uint32_t window_;
};

// Periodic cross-correlation of two +-1 sequences at a lag
inline int64_t periodic_correlation(const std::vector<int> &a, const std::vector<int> &b, size_t lag) {
  int64_t sum = 0;
  const size_t n = a.size();
  for (size_t i = 0; i < n; ++i) sum += (a[i] ^ b[(i + lag) % n]) ? -1 : 1;
  return sum;
}

}  // namespace apd
