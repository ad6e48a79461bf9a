#pragma once

#include <algorithm>
#include <cmath>
#include <utility>

namespace apd {

// TELEMETRY ES/N0 BIAS MODEL
// Written from doc/interface.rst, section Telemetry: the expected raw Es/N0 at the design
// settings (216 ksym/s, BL = 500 Hz, 0.143 dB of band-limiting, dumps of 8192 half-symbols), and
// the correction of each entry of the 2^-3 log2 grid, taken at the centre of its raw range.
inline double expected_raw_esn0_db(double esn0) {
  const double cn0 = esn0 * 216e3;
  const double phase_variance = 500.0 / cn0 * (1.0 + 1.0 / esn0);
  const double rho = 1.0 / (4.0 * phase_variance);
  const double jitter = rho > 600.0 ? 1.0 - 0.5 / rho - 0.125 / (rho * rho)
                                    : std::cyl_bessel_i(1.0, rho) / std::cyl_bessel_i(0.0, rho);
  const double signal = esn0 * std::pow(10.0, -0.0143);
  const double m = signal * jitter / (signal + 2.0);
  const double spread = ((1.0 - m) * (1.0 - m) * (4.0 * signal + 2.0) + (1.0 + m) * (1.0 + m) * 2.0) /
                        (8192.0 * (signal + 2.0) * (signal + 2.0));
  const double curvature = 10.0 / std::log(10.0) * (1.0 / ((1.0 - m) * (1.0 - m)) - 1.0 / (m * m));
  return 10.0 * std::log10(2.0 * m / (1.0 - m)) + 0.5 * curvature * spread;
}

inline double esn0_entry_correction_db(int index) {
  const double raw_db = (-4.0 + (index + 0.5) / 8.0) * 10.0 * std::log10(2.0);
  double low = -30.0, high = 40.0;
  for (int step = 0; step < 100; ++step) {
    const double middle = 0.5 * (low + high);
    if (expected_raw_esn0_db(std::pow(10.0, middle / 10.0)) < raw_db) low = middle;
    else high = middle;
  }
  return 0.5 * (low + high) - raw_db;
}

// Entries a raw Es/N0 can select. Near a grid edge the block's own logarithm may fall on either
// side, so both neighbours are returned there.
inline std::pair<int, int> esn0_entries(double raw_db) {
  const double position = (raw_db / (10.0 * std::log10(2.0)) + 4.0) * 8.0;
  auto entry = [](double value) { return static_cast<int>(std::clamp(std::floor(value), 0.0, 63.0)); };
  return {entry(position - 0.08), entry(position + 0.08)};
}

}  // namespace apd
