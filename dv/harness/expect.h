#pragma once

#include <cmath>
#include <cstdint>

namespace apd {

// Register words and expected readings computed from stimulus figures alone

constexpr unsigned kSlotCycles = 16;

inline double baseband_rate(double sample_rate) { return sample_rate / kSlotCycles; }

// Carrier NCO increment, 2^-32 cycle per clk
inline int64_t nco_word(double frequency, double sample_rate) {
  return std::llround(frequency / sample_rate * 4294967296.0);
}

inline double nco_frequency(int64_t word, double sample_rate) {
  return static_cast<double>(word) * sample_rate / 4294967296.0;
}

// Code NCO increment, 2^-48 half-chip per baseband sample
inline uint64_t chip_rate_word(double chip_rate, double sample_rate) {
  return static_cast<uint64_t>(
      std::llround(2.0 * chip_rate / baseband_rate(sample_rate) * 281474976710656.0));
}

// Code rate offset that a carrier Doppler implies, same units as the chip rate word
inline int64_t code_doppler_word(double doppler, double chip_rate, double rf_frequency,
                                 double sample_rate) {
  const double offset = chip_rate * doppler / rf_frequency;
  return std::llround(2.0 * offset / baseband_rate(sample_rate) * 281474976710656.0);
}

// Symbol timing NCO increment, 2^-32 half-symbol per baseband sample
inline uint64_t half_symbol_rate_word(double symbol_rate, double sample_rate) {
  return static_cast<uint64_t>(
      std::llround(2.0 * symbol_rate / baseband_rate(sample_rate) * 4294967296.0));
}

inline double samples_per_half_symbol(double symbol_rate, double sample_rate) {
  return baseband_rate(sample_rate) / (2.0 * symbol_rate);
}

// Es/N0 in dB of a symbol of rate symbol_rate at a given C/N0
inline double es_n0_db(double cn0_dbhz, double symbol_rate) {
  return cn0_dbhz - 10.0 * std::log10(symbol_rate);
}

// Ideal coherent BPSK symbol error rate, Q(sqrt(2 Es/N0))
inline double bpsk_symbol_error(double es_n0_db_value) {
  const double ratio = std::pow(10.0, es_n0_db_value / 10.0);
  return 0.5 * std::erfc(std::sqrt(ratio));
}

// Smallest k with P(X <= k) >= confidence for X ~ Poisson(mean)
// Terms are formed in the log domain, because exp(-mean) underflows to zero above a mean of
// about 745 and a running product would then never reach the confidence.
inline unsigned poisson_quantile(double mean, double confidence) {
  if (mean <= 0.0) return 0;
  const unsigned limit = static_cast<unsigned>(mean + 20.0 * std::sqrt(mean) + 100.0);
  const double log_mean = std::log(mean);
  double sum = 0.0;
  for (unsigned k = 0; k < limit; ++k) {
    sum += std::exp(static_cast<double>(k) * log_mean - mean - std::lgamma(static_cast<double>(k) + 1.0));
    if (sum >= confidence) return k;
  }
  return limit;
}

}  // namespace apd
