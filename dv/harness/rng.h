#pragma once

#include <cmath>
#include <cstdint>
#include <string>

namespace apd {

// Xoshiro256** seeded through SplitMix64. Every stream is derived from a
// test seed and a stream name, so adding a stream never shifts another one.
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) { reseed(seed); }

  Rng(uint64_t seed, const std::string& stream) { reseed(seed ^ hash(stream)); }

  void reseed(uint64_t seed) {
    uint64_t mix = seed;
    for (uint64_t& word : state_) word = splitmix(mix);
    has_spare_ = false;
  }

  uint64_t next() {
    const uint64_t result = rotl(state_[1] * 5, 7) * 9;
    const uint64_t shifted = state_[1] << 17;
    state_[2] ^= state_[0];
    state_[3] ^= state_[1];
    state_[1] ^= state_[2];
    state_[0] ^= state_[3];
    state_[2] ^= shifted;
    state_[3] = rotl(state_[3], 45);
    return result;
  }

  // [0, 1) with 53 random bits
  double uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }

  // [0, bound)
  uint64_t below(uint64_t bound) { return bound ? next() % bound : 0; }

  bool bit() { return (next() >> 63) != 0; }

  bool chance(double probability) { return uniform() < probability; }

  // Unit-variance Gaussian, polar Box-Muller
  double normal() {
    if (has_spare_) {
      has_spare_ = false;
      return spare_;
    }
    double u, v, s;
    do {
      u = 2.0 * uniform() - 1.0;
      v = 2.0 * uniform() - 1.0;
      s = u * u + v * v;
    } while (s >= 1.0 || s == 0.0);
    const double scale = std::sqrt(-2.0 * std::log(s) / s);
    spare_ = v * scale;
    has_spare_ = true;
    return u * scale;
  }

  static uint64_t hash(const std::string& text) {
    uint64_t value = 0xcbf29ce484222325ull;
    for (unsigned char c : text) {
      value ^= c;
      value *= 0x100000001b3ull;
    }
    return value;
  }

 private:
  static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

  static uint64_t splitmix(uint64_t& x) {
    uint64_t z = (x += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }

  uint64_t state_[4];
  double spare_ = 0.0;
  bool has_spare_ = false;
};

}  // namespace apd
