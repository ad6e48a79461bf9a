#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "rng.h"

namespace apd {

class CaseFile;

enum class DataMode {
  random,  // independent equiprobable symbols
  fill,    // constant idle fill symbol
  none     // unmodulated spread carrier
};

struct Fade {
  double start;        // s
  double stop;         // s
  double attenuation;  // dB, signal only
};

struct PhaseStep {
  double time;     // s
  double radians;  // added to the carrier phase from this time on
};

struct SignalConfig {
  double sample_rate = 1e9 / 3.0;  // ADC and clk rate, 3.0 ns period
  double if_frequency = 80e6;
  double rf_frequency = 2.1e9;  // sets the code and symbol Doppler
  double chip_rate = 3.08e6;
  double symbol_rate = 216e3;

  // DOPPLER PROFILE
  double doppler = 0.0;       // Hz at t = 0
  double doppler_rate = 0.0;  // Hz/s

  // PHASES AT T = 0
  double carrier_phase = 0.0;  // rad
  double code_offset = 0.0;    // chips into the period
  double symbol_offset = 0.0;  // symbols, in [0, 1)

  // LEVELS
  bool signal = true;
  bool noise = true;
  double cn0_dbhz = 60.0;
  double noise_rms = 256.0;  // ADC LSB at 0 dB VGA gain
  unsigned vga_delay = 16;   // clk cycles from vga_gain to the sample it scales
  unsigned adc_bits = 12;

  // DATA
  DataMode data_mode = DataMode::random;
  unsigned fill_symbol = 0;

  std::vector<Fade> fades;
  std::vector<PhaseStep> phase_steps;

  // Reads keys named like the fields. A fade is fade_N start,stop,dB and a
  // phase step is step_N time,rad, with N counting from 0.
  bool load(const CaseFile& file, std::string& error);
};

// One real 12-bit ADC sample per clk of a Bi-phase-L, PN-spread BPSK carrier
// at IF with AWGN, scaled by the VGA and quantized.
class IfGenerator {
 public:
  IfGenerator(const SignalConfig& config, std::vector<uint8_t> code, uint64_t seed);

  // vga_word is the VGA output seen in this cycle
  int next(unsigned vga_word);

  uint64_t cycle() const { return cycle_; }
  double time() const { return cycle_ / config_.sample_rate; }
  double doppler_now() const { return config_.doppler + config_.doppler_rate * time(); }

  // Transmitted symbols so far. symbols()[k] is the data bit of symbol k,
  // counted from the symbol in progress at t = 0.
  const std::vector<uint8_t>& symbols() const { return symbols_; }
  uint64_t symbol_now() const { return symbol_count_; }
  double symbol_position() const { return symbol_count_ + symbol_fraction_; }

  // Decisions of an ideal coherent receiver on the same ADC samples, with
  // the true carrier phase, code and symbol timing (one per completed symbol)
  const std::vector<uint8_t>& reference_decisions() const { return reference_; }
  size_t reference_errors(size_t first, size_t last) const;

  double amplitude() const { return amplitude_; }
  double noise_sigma() const { return noise_sigma_; }
  double input_rms() const;
  uint64_t clipped() const { return clipped_; }
  const SignalConfig& config() const { return config_; }

  // Run-time changes keep every phase continuous
  void set_cn0(double cn0_dbhz);
  void set_signal(bool on) { config_.signal = on; }

  // Run-time steps from the next sample on, for antenna and relay switches
  void step_phase(double radians) { phase_offset_ += radians; }
  void step_code(double chips);
  double code_position() const { return code_chips_; }

  // Called with each ADC sample as it is made, for a model on the same samples
  void set_observer(void (*observer)(int, void*), void* context) {
    observer_ = observer;
    observer_context_ = context;
  }

 private:
  void draw_symbol();

  SignalConfig config_;
  std::vector<uint8_t> code_;
  Rng data_rng_;
  Rng noise_rng_;

  double amplitude_ = 0.0;
  double noise_sigma_ = 0.0;
  double gain_table_[256];
  std::vector<uint8_t> vga_line_;
  size_t vga_index_ = 0;

  uint64_t cycle_ = 0;
  double carrier_cycles_ = 0.0;  // fractional
  double code_chips_ = 0.0;      // within the period
  double symbol_fraction_ = 0.0;
  uint64_t symbol_count_ = 0;
  std::vector<uint8_t> symbols_;
  std::vector<uint8_t> reference_;
  double reference_half_[2] = {0.0, 0.0};

  std::vector<double> fade_gains_;
  double phase_offset_ = 0.0;
  size_t next_step_ = 0;
  int adc_max_ = 2047;
  int adc_min_ = -2048;
  uint64_t clipped_ = 0;
  void (*observer_)(int, void*) = nullptr;
  void* observer_context_ = nullptr;
};

// Carrier power over the noise at the ADC input, both before the VGA
double carrier_amplitude(double cn0_dbhz, double noise_rms, double sample_rate);

// VGA law
double vga_gain_db(unsigned vga_word);

}  // namespace apd
