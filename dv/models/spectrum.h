#pragma once

#include <cmath>
#include <complex>
#include <cstddef>
#include <vector>

namespace apd {

// In-place radix-2 FFT, size must be a power of two
inline void fft(std::vector<std::complex<double>> &data) {
  const size_t n = data.size();
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }
  for (size_t length = 2; length <= n; length <<= 1) {
    const double angle = -2.0 * M_PI / static_cast<double>(length);
    const std::complex<double> root(std::cos(angle), std::sin(angle));
    for (size_t start = 0; start < n; start += length) {
      std::complex<double> twiddle(1.0, 0.0);
      for (size_t k = 0; k < length / 2; ++k) {
        const auto even = data[start + k];
        const auto odd = data[start + k + length / 2] * twiddle;
        data[start + k] = even + odd;
        data[start + k + length / 2] = even - odd;
        twiddle *= root;
      }
    }
  }
}

// Power spectrum with a 4-term Blackman-Harris window (sidelobes near -92 dB)
inline std::vector<double> power_spectrum(const std::vector<std::complex<double>> &samples) {
  const size_t n = samples.size();
  std::vector<std::complex<double>> data(n);
  for (size_t i = 0; i < n; ++i) {
    const double x = 2.0 * M_PI * static_cast<double>(i) / static_cast<double>(n);
    const double window = 0.35875 - 0.48829 * std::cos(x) + 0.14128 * std::cos(2 * x) - 0.01168 * std::cos(3 * x);
    data[i] = samples[i] * window;
  }
  fft(data);
  std::vector<double> power(n);
  for (size_t i = 0; i < n; ++i) power[i] = std::norm(data[i]);
  return power;
}

struct SpurResult {
  size_t carrier_bin = 0;
  size_t spur_bin = 0;
  double carrier_power = 0.0;
  double spur_dbc = 0.0;
};

// Strongest spur outside the carrier's main lobe, relative to the carrier. Both powers are summed
// over their main lobes, so a spur between two bins is not understated.
inline SpurResult worst_spur(const std::vector<double> &power, size_t lobe_half_width = 5) {
  const size_t n = power.size();
  SpurResult result;
  for (size_t i = 0; i < n; ++i)
    if (power[i] > power[result.carrier_bin]) result.carrier_bin = i;
  auto distance = [n](size_t a, size_t b) {
    const size_t d = a > b ? a - b : b - a;
    return d < n - d ? d : n - d;
  };
  double carrier = 0.0, spur = 0.0;
  for (size_t i = 0; i < n; ++i) {
    if (distance(i, result.carrier_bin) <= lobe_half_width) {
      carrier += power[i];
    } else if (power[i] > spur) {
      spur = power[i];
      result.spur_bin = i;
    }
  }
  double spur_lobe = 0.0;
  for (size_t i = 0; i < n; ++i)
    if (distance(i, result.spur_bin) <= lobe_half_width && distance(i, result.carrier_bin) > lobe_half_width)
      spur_lobe += power[i];
  result.carrier_power = carrier;
  result.spur_dbc = 10.0 * std::log10((spur_lobe + 1e-300) / carrier);
  return result;
}

}  // namespace apd
