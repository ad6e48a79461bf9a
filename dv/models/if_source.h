#pragma once

#include <cmath>
#include <cstdint>

#include "fixed_point.h"
#include "random_source.h"

namespace apd {

constexpr double kSampleRate = 333.33e6;

// Real IF at the ADC: a tone, a BPSK carrier with random chips and white noise, rounded and
// clipped to the ADC width. Amplitudes are in ADC LSBs.
class IfSource {
 public:
  explicit IfSource(uint64_t seed) : random_(seed) {}

  double tone_amplitude = 0.0;
  double tone_frequency = 80e6;
  double bpsk_amplitude = 0.0;
  double bpsk_frequency = 80e6;
  double bpsk_chip_rate = 1e6;
  double noise_sigma = 0.0;
  double gain = 1.0;  // linear, applied to the whole sum before the ADC
  int adc_bits = 12;

  int64_t next() {
    double value = 0.0;
    if (tone_amplitude != 0.0) value += tone_amplitude * std::cos(tone_phase_);
    if (bpsk_amplitude != 0.0) {
      chip_phase_ += bpsk_chip_rate / kSampleRate;
      if (chip_phase_ >= 1.0) {
        chip_phase_ -= 1.0;
        chip_sign_ = random_.bit() ? -1.0 : 1.0;
      }
      value += bpsk_amplitude * chip_sign_ * std::cos(bpsk_phase_);
    }
    if (noise_sigma != 0.0) value += noise_sigma * random_.gaussian();
    value *= gain;

    tone_phase_ = std::fmod(tone_phase_ + 2.0 * M_PI * tone_frequency / kSampleRate, 2.0 * M_PI);
    bpsk_phase_ = std::fmod(bpsk_phase_ + 2.0 * M_PI * bpsk_frequency / kSampleRate, 2.0 * M_PI);

    const int64_t rounded = static_cast<int64_t>(std::llround(value));
    return saturate_signed(rounded, adc_bits);
  }

  RandomSource &random() { return random_; }

 private:
  RandomSource random_;
  double tone_phase_ = 0.0;
  double bpsk_phase_ = 0.0;
  double chip_phase_ = 0.0;
  double chip_sign_ = 1.0;
};

}  // namespace apd
