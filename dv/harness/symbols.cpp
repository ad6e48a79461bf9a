#include "symbols.h"

#include <cstdint>

namespace apd {

Alignment align_symbols(const std::vector<uint8_t>& received, size_t first, size_t window,
                        const std::vector<uint8_t>& sent, int64_t low, int64_t high,
                        size_t max_errors) {
  Alignment best;
  best.window = window;
  size_t runner_up = 0;
  if (first + window > received.size()) return best;

  for (int64_t offset = low; offset <= high; ++offset) {
    const int64_t start = static_cast<int64_t>(first) + offset;
    if (start < 0 || start + static_cast<int64_t>(window) > static_cast<int64_t>(sent.size())) {
      continue;
    }
    size_t same = 0;
    for (size_t index = 0; index < window; ++index) {
      same += received[first + index] == sent[start + index] ? 1 : 0;
    }
    const size_t score = same > window - same ? same : window - same;
    if (score > best.agree) {
      runner_up = best.agree;
      best.agree = score;
      best.offset = offset;
      best.inverted = same < window - same;
    } else if (score > runner_up) {
      runner_up = score;
    }
  }

  // Random data gives about window / 2 at a wrong offset
  best.found = best.agree + max_errors >= window && runner_up + window / 4 < best.agree;
  return best;
}

size_t count_symbol_errors(const std::vector<uint8_t>& received, size_t first, size_t last,
                           const std::vector<uint8_t>& sent, const Alignment& alignment) {
  size_t errors = 0;
  for (size_t index = first; index < last && index < received.size(); ++index) {
    const int64_t position = static_cast<int64_t>(index) + alignment.offset;
    if (position < 0 || position >= static_cast<int64_t>(sent.size())) {
      ++errors;
      continue;
    }
    const uint8_t expected = sent[position] ^ (alignment.inverted ? 1 : 0);
    errors += received[index] != expected ? 1 : 0;
  }
  return errors;
}

size_t errors_with_deletions(const std::vector<uint8_t>& received,
                             const std::vector<uint8_t>& sent, int64_t first_sent,
                             size_t deletions, bool inverted) {
  const size_t count = received.size();
  if (first_sent < 0 || first_sent + count + deletions > sent.size()) return SIZE_MAX;
  const uint8_t flip = inverted ? 1 : 0;

  // cost[j] holds the fewest errors with j sent symbols skipped so far
  std::vector<size_t> cost(deletions + 1, 0);
  for (size_t index = 0; index <= count; ++index) {
    for (size_t skip = 1; skip <= deletions; ++skip) {
      if (cost[skip - 1] < cost[skip]) cost[skip] = cost[skip - 1];
    }
    if (index == count) break;
    for (size_t skip = 0; skip <= deletions; ++skip) {
      const uint8_t expected = sent[first_sent + index + skip] ^ flip;
      cost[skip] += received[index] != expected ? 1 : 0;
    }
  }
  return cost[deletions];
}

}  // namespace apd
