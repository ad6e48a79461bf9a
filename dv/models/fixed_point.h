#pragma once

#include <cstdint>

namespace apd {

inline uint64_t unsigned_max(int bits) { return bits >= 64 ? ~0ull : (1ull << bits) - 1; }
inline int64_t signed_max(int bits) { return (int64_t(1) << (bits - 1)) - 1; }
inline int64_t signed_min(int bits) { return -(int64_t(1) << (bits - 1)); }

// Two's complement wrap of x to a signed field of the given width
inline int64_t wrap_signed(int64_t x, int bits) {
  const uint64_t mask = unsigned_max(bits);
  uint64_t u = static_cast<uint64_t>(x) & mask;
  if (bits < 64 && (u >> (bits - 1)) & 1) u |= ~mask;
  return static_cast<int64_t>(u);
}

inline int64_t saturate_signed(int64_t x, int bits) {
  if (x > signed_max(bits)) return signed_max(bits);
  if (x < signed_min(bits)) return signed_min(bits);
  return x;
}

// ROUNDING SHIFTS
// Arithmetic right shift, rounds toward minus infinity
inline int64_t shift_floor(int64_t x, int shift) { return shift <= 0 ? x * (int64_t(1) << -shift) : x >> shift; }

// Adds half an LSB before the shift, so ties go toward plus infinity
inline int64_t shift_round_half_up(int64_t x, int shift) {
  if (shift <= 0) return x * (int64_t(1) << -shift);
  return (x + (int64_t(1) << (shift - 1))) >> shift;
}

// FIELDS OF A PACKED WORD
inline uint64_t bits_of(uint64_t word, int lsb, int width) { return (word >> lsb) & unsigned_max(width); }

inline int64_t signed_bits_of(uint64_t word, int lsb, int width) {
  return wrap_signed(static_cast<int64_t>(bits_of(word, lsb, width)), width);
}

}  // namespace apd
