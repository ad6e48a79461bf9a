#include "rx_receiver.h"

#include <algorithm>
#include <cmath>

namespace apd {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr int kDecimation = 16;
constexpr int kChainDelay = 90;        // ADC samples, centre of the 181-tap chain response
constexpr int kPrimeHalfSymbols = 512;  // at the true signal, to set the arm gains
constexpr double kPromptScale = 8.0;    // shaped chip of 64 over the despreader shift of 3

const double kCicTaps[13] = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
const double kHalfbandTaps[15] = {-15, 0, 84, 0, -296, 0, 1251, 2048, 1251, 0, -296, 0, 84, 0, -15};

std::vector<double> stretch(const double *taps, size_t count, int factor) {
  std::vector<double> out((count - 1) * factor + 1, 0.0);
  for (size_t i = 0; i < count; ++i) out[i * factor] = taps[i];
  return out;
}

std::vector<double> convolve(const std::vector<double> &x, const std::vector<double> &y) {
  std::vector<double> out(x.size() + y.size() - 1, 0.0);
  for (size_t i = 0; i < x.size(); ++i) {
    for (size_t j = 0; j < y.size(); ++j) out[i + j] += x[i] * y[j];
  }
  return out;
}

std::vector<double> chain_response() {
  const std::vector<double> cic(kCicTaps, kCicTaps + 13);
  return convolve(convolve(cic, stretch(kHalfbandTaps, 15, 4)), stretch(kHalfbandTaps, 15, 8));
}

double wrap_pi(double angle) {
  return angle - kTwoPi * std::floor((angle + 0.5 * kTwoPi) / kTwoPi);
}

int leading_one(unsigned value) {
  int index = 0;
  for (int bit = 0; bit < 32; ++bit) {
    if ((value >> bit) & 1u) index = bit;
  }
  return index;
}

}  // namespace

std::vector<double> chain_step_response() {
  const std::vector<double> response = chain_response();
  double total = 0.0;
  for (double tap : response) total += tap;
  std::vector<double> step(response.size());
  double partial = 0.0;
  for (size_t k = 0; k < response.size(); ++k) {
    partial += response[k];
    step[k] = partial / total;
  }
  return step;
}

// SIGNAL

double RxSignal::carrier_radians(double seconds) const {
  const double cycles = doppler * seconds + 0.5 * doppler_rate * seconds * seconds;
  return carrier_phase + kTwoPi * cycles;
}

double RxSignal::code_chips(double seconds) const {
  const double stretched =
      seconds + (doppler * seconds + 0.5 * doppler_rate * seconds * seconds) / rf_frequency;
  return code_offset + chip_rate * stretched;
}

double RxSignal::symbols(double seconds) const {
  const double stretched =
      seconds + (doppler * seconds + 0.5 * doppler_rate * seconds * seconds) / rf_frequency;
  return symbol_offset - std::floor(symbol_offset) + symbol_rate * stretched;
}

// TRACKER

RxTracker::RxTracker(const RxSettings &settings, const RxSignal &signal, const RxLoops &loops)
    : settings_(settings),
      signal_(signal),
      loops_(loops),
      carrier_(settings.carrier),
      step_response_(chain_step_response()),
      baseband_rate_(signal.sample_rate / kDecimation) {}

void RxTracker::start(double seconds) {
  started_ = true;
  priming_ = kPrimeHalfSymbols;
  prime_power_ = prime_magnitude_ = 0.0;
  prime_count_ = 0;
  half_ = static_cast<int64_t>(std::floor(2.0 * signal_.symbols(seconds)));
  have_previous_ = false;
  prompt_sum_ = {0.0, 0.0};
  mid_open_ = mid_closed_ = 0.0;
  early_ = late_ = {0.0, 0.0};
}

double RxTracker::chip_value(double position) const {
  const int64_t size = static_cast<int64_t>(signal_.code.size());
  const int64_t index = static_cast<int64_t>(std::floor(position));
  return signal_.code[static_cast<size_t>(((index % size) + size) % size)] ? -1.0 : 1.0;
}

// Chip waveform after the front-end chain, +-1 away from an edge
double RxTracker::shaped_chip(double position, double adc_per_chip) const {
  const double start = std::floor(position);
  const double current = chip_value(position);
  const double before = chip_value(position - 1.0);
  const double after = chip_value(position + 1.0);
  const auto step_at = [this](double offset) {
    const double index = offset + kChainDelay;
    if (index <= 0.0) return 0.0;
    if (index >= static_cast<double>(step_response_.size() - 1)) return 1.0;
    const size_t low = static_cast<size_t>(index);
    const double fraction = index - static_cast<double>(low);
    return step_response_[low] + fraction * (step_response_[low + 1] - step_response_[low]);
  };
  const double since_start = (position - start) * adc_per_chip;
  const double to_end = (start + 1.0 - position) * adc_per_chip;
  return current + (before - current) * (1.0 - step_at(since_start)) +
         (after - current) * (1.0 - step_at(to_end));
}

void RxTracker::sample(std::complex<double> value, double seconds) {
  if (!started_) return;
  const double period = static_cast<double>(signal_.code.size());

  // TRUE SIGNAL AT THIS SAMPLE
  const double true_phase = signal_.carrier_radians(seconds);
  double true_code = std::fmod(signal_.code_chips(seconds), period);
  if (true_code < 0.0) true_code += period;
  const double true_position = 2.0 * signal_.symbols(seconds);

  // HALF-SYMBOL BOUNDARY
  const auto timing_position = [&]() {
    return priming_ == 0 && loops_.timing ? position_ : true_position;
  };
  double position = timing_position();
  if (static_cast<int64_t>(std::floor(position)) != half_) {
    end_half_symbol(seconds);
    position = timing_position();
    half_ = static_cast<int64_t>(std::floor(position));
  }
  const bool live = priming_ == 0;

  // DEROTATION AND DESPREADING
  const double phase = live && loops_.carrier ? carrier_phase_ : true_phase;
  const std::complex<double> rotated = value * std::polar(1.0, -phase);
  const double code = live && loops_.code ? code_position_ : true_code;
  const double chip_rate = 0.5 * code_rate_ * baseband_rate_;
  const double adc_per_chip =
      signal_.sample_rate / (live && chip_rate > 0.0 ? chip_rate : settings_.chip_rate);
  const std::complex<double> prompt =
      rotated * (shaped_chip(code, adc_per_chip) * kPromptScale);
  early_ += rotated * chip_value(code + 0.5);
  late_ += rotated * chip_value(code - 0.5);

  // ARMS
  prompt_sum_ += prompt;
  const double fraction = position - std::floor(position);
  const double mid_half_width = 0.5 * std::ldexp(1.0, -settings_.dttl_window);
  if (fraction >= 1.0 - mid_half_width) mid_open_ += prompt.real();
  if (fraction < mid_half_width) mid_closed_ += prompt.real();
  if (live && loops_.carrier) carrier_.add(prompt, false);

  // ERROR STATISTICS
  if (live) {
    if (loops_.carrier) {
      const double doubled = wrap_pi(2.0 * (phase - true_phase));
      carrier_square_ += doubled * doubled;
      ++carrier_count_;
    }
    if (loops_.code) {
      double error = code - true_code;
      error -= period * std::floor(error / period + 0.5);
      code_square_ += error * error;
      ++code_count_;
    }
    if (loops_.timing) {
      const double error = (position - true_position) / settings_.half_symbol_rate;
      timing_square_ += error * error;
      ++timing_count_;
    }
  }

  // NCO STEPS
  if (live) {
    carrier_phase_ += kTwoPi * doppler_hz_ / baseband_rate_;
    if (carrier_phase_ > kTwoPi || carrier_phase_ < -kTwoPi) {
      carrier_phase_ = std::fmod(carrier_phase_, kTwoPi);
    }
    code_position_ += 0.5 * code_rate_;
    if (code_position_ >= period) code_position_ -= period;
    if (code_position_ < 0.0) code_position_ += period;
    position_ += settings_.half_symbol_rate - timing_offset_;
  }
}

void RxTracker::end_half_symbol(double seconds) {
  const double arm_scale = std::ldexp(1.0, -settings_.symsync_arm_shift);
  const double word = prompt_sum_.real() * arm_scale;
  const double doppler_lsb = signal_.sample_rate / 4294967296.0;

  // PRIMING AT THE TRUE SIGNAL
  if (priming_ > 0) {
    prime_power_ += std::pow(prompt_sum_.real(), 2) - std::pow(prompt_sum_.imag(), 2);
    prime_magnitude_ += std::fabs(word);
    ++prime_count_;
    if (--priming_ == 0) {
      const double doppler = signal_.doppler_at(seconds);
      const double rate_scale = 1.0 + doppler / signal_.rf_frequency;
      const double period = static_cast<double>(signal_.code.size());
      double code = std::fmod(signal_.code_chips(seconds), period);
      if (code < 0.0) code += period;

      carrier_phase_ = signal_.carrier_radians(seconds);
      doppler_hz_ = doppler;
      const double carrier_scale = std::ldexp(1.0, -settings_.carrier.arm_shift);
      const double power = prime_power_ / prime_count_ * carrier_scale * carrier_scale;
      const double carrier_gain =
          power > 0.0 ? std::sqrt(settings_.carrier.coh_ref * 1024.0 / power) : 1.0;
      carrier_.start_track(doppler / doppler_lsb, carrier_gain);

      code_position_ = code;
      code_integrator_ =
          2.0 * settings_.chip_rate * doppler / signal_.rf_frequency / baseband_rate_;
      code_rate_ = 2.0 * settings_.chip_rate / baseband_rate_ + code_integrator_;
      aid_average_ = aid_reference_ = doppler;

      position_ = 2.0 * signal_.symbols(seconds);
      timing_integrator_ =
          settings_.half_symbol_rate - 2.0 * signal_.symbol_rate * rate_scale / baseband_rate_;
      timing_offset_ = timing_integrator_;
      gain_ = settings_.amp_ref / (2.0 * prime_magnitude_ / prime_count_);
    }
  } else {
    // CARRIER LOOP
    if (loops_.carrier) {
      carrier_.add({0.0, 0.0}, true);
      doppler_hz_ = carrier_.doppler() * doppler_lsb;
    } else {
      doppler_hz_ = signal_.doppler_at(seconds);
    }

    // CODE LOOP, AIDED
    const double early_power = std::norm(early_), late_power = std::norm(late_);
    const double total = early_power + late_power;
    const double discriminator = total > 0.0 ? (early_power - late_power) / total : 0.0;
    const double scaled = discriminator * 32768.0;
    code_integrator_ += scaled * std::ldexp(1.0, settings_.dll_ki_shift - 60);
    aid_average_ += (doppler_hz_ - aid_average_) / 256.0;
    const double aid =
        2.0 * settings_.aid_ratio * (aid_average_ - aid_reference_) / baseband_rate_;
    code_rate_ = 2.0 * settings_.chip_rate / baseband_rate_ + code_integrator_ +
                 scaled * std::ldexp(1.0, settings_.dll_kp_shift - 60) + aid;

    // DTTL AND AMPLITUDE
    if (have_previous_ && previous_half_ == half_ - 1 &&
        (previous_arm_ < 0.0) != (word < 0.0)) {
      const double mid = mid_closed_ * arm_scale;
      const double error = gain_ * 16.0 * (previous_arm_ < 0.0 ? -mid : mid);
      timing_integrator_ += error * std::ldexp(1.0, -16 - settings_.dttl_ki_shift);
      const double proportional = error * std::ldexp(1.0, -16 - settings_.dttl_kp_shift);
      timing_offset_ = timing_integrator_ + proportional;
    }
    const double level = std::min(255.0, 2.0 * gain_ * std::fabs(word));
    gain_ += (settings_.amp_ref - level) * std::ldexp(1.0, -16 - settings_.amp_shift);
  }
  // HARD DECISION ON A SECOND HALF
  if (have_previous_ && previous_half_ == half_ - 1 && (half_ & 1) == 1 && half_ >= 0) {
    const size_t symbol = static_cast<size_t>(half_ / 2);
    if (decisions_.size() <= symbol) {
      decisions_.resize(symbol + 1, 0);
      decided_.resize(symbol + 1, 0);
    }
    decisions_[symbol] = previous_arm_ - word < 0.0 ? 1 : 0;
    decided_[symbol] = 1;
  }
  previous_arm_ = word;
  previous_half_ = half_;
  have_previous_ = true;
  prompt_sum_ = {0.0, 0.0};
  mid_closed_ = mid_open_;
  mid_open_ = 0.0;
  early_ = late_ = {0.0, 0.0};
}

size_t RxTracker::errors(const std::vector<uint8_t> &sent, size_t first, size_t last,
                         size_t &missing) const {
  size_t count = 0;
  missing = 0;
  for (size_t symbol = first; symbol < last; ++symbol) {
    if (symbol >= decided_.size() || symbol >= sent.size() || !decided_[symbol]) {
      ++missing;
      continue;
    }
    count += decisions_[symbol] != sent[symbol] ? 1 : 0;
  }
  return count;
}

double RxTracker::code_error_rms() const {
  return code_count_ ? std::sqrt(code_square_ / code_count_) : 0.0;
}

double RxTracker::timing_error_rms() const {
  return timing_count_ ? std::sqrt(timing_square_ / timing_count_) : 0.0;
}

double RxTracker::carrier_error_rms() const {
  if (carrier_count_ == 0) return 0.0;
  return std::sqrt(carrier_square_ / carrier_count_) * 360.0 / kTwoPi;
}

// RECEIVER

RxReceiver::RxReceiver(const RxSettings &settings, const RxSignal &signal)
    : settings_(settings), signal_(signal) {
  const double mixer_scale = 2047.0 / 512.0;
  taps_ = chain_response();
  for (double &tap : taps_) tap *= mixer_scale / (128.0 * 4096.0 * 4096.0);
  history_.assign(taps_.size(), {0.0, 0.0});
  trackers_.reserve(8);
}

RxTracker &RxReceiver::add_tracker(const RxLoops &loops) {
  trackers_.emplace_back(settings_, signal_, loops);
  return trackers_.back();
}

void RxReceiver::adc(int value) {
  const uint64_t k = count_++;

  // MIXER
  const std::complex<double> mixed =
      static_cast<double>(value) * std::polar(1.0, -kTwoPi * mixer_cycles_);
  mixer_cycles_ += signal_.if_frequency / signal_.sample_rate;
  mixer_cycles_ -= std::floor(mixer_cycles_);
  newest_ = (newest_ + 1) % history_.size();
  history_[newest_] = mixed;
  if (k % kDecimation != kDecimation - 1) return;

  // CHAIN RESPONSE AND DIGITAL GAIN
  std::complex<double> sum = {0.0, 0.0};
  size_t index = newest_;
  for (size_t tap = 0; tap < taps_.size(); ++tap) {
    sum += taps_[tap] * history_[index];
    index = index == 0 ? history_.size() - 1 : index - 1;
  }
  const std::complex<double> output = sum * gain_;

  // NONCOHERENT AGC
  window_sum_ += std::fabs(output.real()) + std::fabs(output.imag());
  if (++window_count_ == 256) {
    const double reference = settings_.agc_ref;
    const double error = std::min(std::max(reference - window_sum_ / 256.0, -0.5 * reference),
                                  0.5 * reference);
    const int shift = leading_one(static_cast<unsigned>(reference)) + settings_.agc_shift;
    gain_ += gain_ * error * std::ldexp(1.0, -shift);
    window_sum_ = 0.0;
    window_count_ = 0;
  }

  // TRACKERS
  const double seconds = (static_cast<double>(k) - kChainDelay) / signal_.sample_rate;
  if (start_pending_) {
    for (RxTracker &tracker : trackers_) tracker.start(seconds);
    start_pending_ = false;
  }
  for (RxTracker &tracker : trackers_) tracker.sample(output, seconds);
}

}  // namespace apd
