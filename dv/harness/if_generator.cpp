#include "if_generator.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

#include "options.h"

namespace apd {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;

bool parse_pair(const std::string& text, double& first, double& second) {
  const size_t comma = text.find(',');
  if (comma == std::string::npos) return false;
  first = std::strtod(text.c_str(), nullptr);
  second = std::strtod(text.c_str() + comma + 1, nullptr);
  return true;
}

}  // namespace

double vga_gain_db(unsigned vga_word) { return 0.25 * (static_cast<double>(vga_word) - 128.0); }

// The real noise of variance noise_rms^2 spreads over 0 to sample_rate / 2,
// so its one-sided density is N0 = noise_rms^2 / (sample_rate / 2). The
// carrier power is C = A^2 / 2 = N0 * 10^(cn0 / 10).
double carrier_amplitude(double cn0_dbhz, double noise_rms, double sample_rate) {
  const double density = noise_rms * noise_rms / (0.5 * sample_rate);
  const double power = density * std::pow(10.0, cn0_dbhz / 10.0);
  return std::sqrt(2.0 * power);
}

bool SignalConfig::load(const CaseFile& file, std::string& error) {
  sample_rate = file.number("sample_rate", sample_rate);
  if_frequency = file.number("if_frequency", if_frequency);
  rf_frequency = file.number("rf_frequency", rf_frequency);
  chip_rate = file.number("chip_rate", chip_rate);
  symbol_rate = file.number("symbol_rate", symbol_rate);
  doppler = file.number("doppler", doppler);
  doppler_rate = file.number("doppler_rate", doppler_rate);
  carrier_phase = file.number("carrier_phase", carrier_phase);
  code_offset = file.number("code_offset", code_offset);
  symbol_offset = file.number("symbol_offset", symbol_offset);
  signal = file.number("signal", signal ? 1 : 0) != 0;
  noise = file.number("noise", noise ? 1 : 0) != 0;
  cn0_dbhz = file.number("cn0_dbhz", cn0_dbhz);
  noise_rms = file.number("noise_rms", noise_rms);
  vga_delay = static_cast<unsigned>(file.number("vga_delay", vga_delay));
  adc_bits = static_cast<unsigned>(file.number("adc_bits", adc_bits));
  fill_symbol = static_cast<unsigned>(file.number("fill_symbol", fill_symbol)) & 1u;

  const std::string mode = file.text("data_mode", "random");
  if (mode == "random") {
    data_mode = DataMode::random;
  } else if (mode == "fill") {
    data_mode = DataMode::fill;
  } else if (mode == "none") {
    data_mode = DataMode::none;
  } else {
    error = "unknown data_mode " + mode;
    return false;
  }

  for (int index = 0; file.has("fade_" + std::to_string(index)); ++index) {
    const std::string text = file.text("fade_" + std::to_string(index));
    const size_t comma = text.find(',');
    Fade fade;
    if (comma == std::string::npos || !parse_pair(text.substr(comma + 1), fade.stop, fade.attenuation)) {
      error = "fade needs start,stop,dB";
      return false;
    }
    fade.start = std::strtod(text.c_str(), nullptr);
    fades.push_back(fade);
  }
  for (int index = 0; file.has("step_" + std::to_string(index)); ++index) {
    PhaseStep step;
    if (!parse_pair(file.text("step_" + std::to_string(index)), step.time, step.radians)) {
      error = "phase step needs time,rad";
      return false;
    }
    phase_steps.push_back(step);
  }

  if (sample_rate <= 0.0 || chip_rate <= 0.0 || symbol_rate <= 0.0 || rf_frequency <= 0.0) {
    error = "rates must be positive";
    return false;
  }
  if (adc_bits < 2 || adc_bits > 16) {
    error = "adc_bits outside 2 to 16";
    return false;
  }
  return true;
}

IfGenerator::IfGenerator(const SignalConfig& config, std::vector<uint8_t> code, uint64_t seed)
    : config_(config),
      code_(std::move(code)),
      data_rng_(seed, "signal.data"),
      noise_rng_(seed, "signal.noise") {
  if (code_.empty()) code_.push_back(0);
  std::sort(config_.phase_steps.begin(), config_.phase_steps.end(),
            [](const PhaseStep& a, const PhaseStep& b) { return a.time < b.time; });

  for (unsigned word = 0; word < 256; ++word) {
    gain_table_[word] = std::pow(10.0, vga_gain_db(word) / 20.0);
  }
  vga_line_.assign(config_.vga_delay + 1, 128);
  for (const Fade& fade : config_.fades) {
    fade_gains_.push_back(std::pow(10.0, -fade.attenuation / 20.0));
  }

  adc_max_ = (1 << (config_.adc_bits - 1)) - 1;
  adc_min_ = -(1 << (config_.adc_bits - 1));

  carrier_cycles_ = 0.0;
  phase_offset_ = config_.carrier_phase;
  code_chips_ = std::fmod(config_.code_offset, static_cast<double>(code_.size()));
  if (code_chips_ < 0.0) code_chips_ += code_.size();
  symbol_fraction_ = config_.symbol_offset - std::floor(config_.symbol_offset);
  set_cn0(config_.cn0_dbhz);
  draw_symbol();
}

void IfGenerator::set_cn0(double cn0_dbhz) {
  config_.cn0_dbhz = cn0_dbhz;
  noise_sigma_ = config_.noise_rms;
  amplitude_ = carrier_amplitude(cn0_dbhz, config_.noise_rms, config_.sample_rate);
}

void IfGenerator::step_code(double chips) {
  const double period = static_cast<double>(code_.size());
  code_chips_ = std::fmod(code_chips_ + chips, period);
  if (code_chips_ < 0.0) code_chips_ += period;
}

double IfGenerator::input_rms() const {
  const double signal_power = config_.signal ? 0.5 * amplitude_ * amplitude_ : 0.0;
  const double noise_power = config_.noise ? noise_sigma_ * noise_sigma_ : 0.0;
  return std::sqrt(signal_power + noise_power);
}

size_t IfGenerator::reference_errors(size_t first, size_t last) const {
  size_t errors = 0;
  for (size_t index = first; index < last && index < reference_.size(); ++index) {
    errors += reference_[index] != symbols_[index] ? 1 : 0;
  }
  return errors;
}

void IfGenerator::draw_symbol() {
  uint8_t value = 0;
  if (config_.data_mode == DataMode::random) {
    value = data_rng_.bit() ? 1 : 0;
  } else if (config_.data_mode == DataMode::fill) {
    value = static_cast<uint8_t>(config_.fill_symbol & 1u);
  }
  symbols_.push_back(value);
}

int IfGenerator::next(unsigned vga_word) {
  const double now = time();

  // VGA DELAY LINE
  vga_line_[vga_index_] = static_cast<uint8_t>(vga_word);
  vga_index_ = (vga_index_ + 1) % vga_line_.size();
  const double gain = gain_table_[vga_line_[vga_index_]];

  // PHASE STEPS
  while (next_step_ < config_.phase_steps.size() && config_.phase_steps[next_step_].time <= now) {
    phase_offset_ += config_.phase_steps[next_step_].radians;
    ++next_step_;
  }

  // SIGNAL
  const unsigned chip = code_[static_cast<size_t>(code_chips_)];
  const unsigned second_half = symbol_fraction_ >= 0.5 ? 1u : 0u;
  const double carrier = std::cos(kTwoPi * carrier_cycles_ + phase_offset_);
  double value = 0.0;
  if (config_.signal) {
    unsigned bit = chip;
    if (config_.data_mode != DataMode::none) bit ^= symbols_.back() ^ second_half;
    double level = bit ? -amplitude_ : amplitude_;
    for (size_t index = 0; index < fade_gains_.size(); ++index) {
      const Fade& fade = config_.fades[index];
      if (now >= fade.start && now < fade.stop) level *= fade_gains_[index];
    }
    value = level * carrier;
  }

  // NOISE AND ADC
  if (config_.noise) value += noise_sigma_ * noise_rng_.normal();
  double scaled = std::nearbyint(gain * value);
  if (scaled > adc_max_) {
    scaled = adc_max_;
    ++clipped_;
  } else if (scaled < adc_min_) {
    scaled = adc_min_;
    ++clipped_;
  }

  // REFERENCE RECEIVER
  reference_half_[second_half] += (chip ? -scaled : scaled) * carrier;

  // ADVANCE TO THE NEXT SAMPLE
  // The frequency is taken at the middle of the sample interval, which
  // integrates a linear Doppler ramp exactly.
  const double step = 1.0 / config_.sample_rate;
  const double doppler = config_.doppler + config_.doppler_rate * (now + 0.5 * step);
  const double scale = 1.0 + doppler / config_.rf_frequency;

  carrier_cycles_ += (config_.if_frequency + doppler) * step;
  carrier_cycles_ -= std::floor(carrier_cycles_);

  code_chips_ += config_.chip_rate * scale * step;
  const double period = static_cast<double>(code_.size());
  if (code_chips_ >= period) code_chips_ -= period;

  symbol_fraction_ += config_.symbol_rate * scale * step;
  if (symbol_fraction_ >= 1.0) {
    symbol_fraction_ -= 1.0;
    ++symbol_count_;
    reference_.push_back(reference_half_[0] - reference_half_[1] < 0.0 ? 1 : 0);
    reference_half_[0] = 0.0;
    reference_half_[1] = 0.0;
    draw_symbol();
  }

  ++cycle_;
  if (observer_) observer_(static_cast<int>(scaled), observer_context_);
  return static_cast<int>(scaled);
}

}  // namespace apd
