#pragma once

#include <complex>
#include <cstdint>
#include <string>
#include <vector>

#include "rx_float.h"

namespace apd {

// Tracking settings of the active register set, as real numbers in register units
struct RxSettings {
  double chip_rate = 3.08e6;      // chip/s, nominal
  double half_symbol_rate = 0.0;  // half-symbols per baseband sample, nominal
  double aid_ratio = 0.0;         // Rc / f_RF
  int dll_kp_shift = 26;
  int dll_ki_shift = 8;
  int dttl_kp_shift = 8;
  int dttl_ki_shift = 23;
  int dttl_window = 2;
  int symsync_arm_shift = 4;
  double amp_ref = 16.0;
  int amp_shift = 3;
  double agc_ref = 640.0;
  int agc_shift = 2;
  RxFloatConfig carrier;
};

// The transmitted signal as the harness builds it, referred to the ADC sample clock
struct RxSignal {
  double sample_rate = 1e9 / 3.0;
  double if_frequency = 80e6;
  double rf_frequency = 2.1e9;
  double chip_rate = 3.08e6;
  double symbol_rate = 216e3;
  double doppler = 0.0;
  double doppler_rate = 0.0;
  double carrier_phase = 0.0;
  double code_offset = 0.0;
  double symbol_offset = 0.0;
  std::vector<uint8_t> code;

  double doppler_at(double seconds) const { return doppler + doppler_rate * seconds; }
  double carrier_radians(double seconds) const;  // at baseband, without the IF
  double code_chips(double seconds) const;        // not wrapped
  double symbols(double seconds) const;           // symbol 0 is the one in progress at t = 0
};

// Which loops run on the signal and which take the true value
struct RxLoops {
  bool carrier = true;
  bool code = true;
  bool timing = true;
  std::string name;
};

// Code loop, carrier loop, DTTL and hard decisions on the model baseband, one loop
// configuration each
class RxTracker {
 public:
  RxTracker(const RxSettings &settings, const RxSignal &signal, const RxLoops &loops);

  void start(double seconds);
  void sample(std::complex<double> value, double seconds);

  const RxLoops &loops() const { return loops_; }
  bool started() const { return started_; }

  // Hard decision of each completed symbol, by symbol index, and whether it was decided
  const std::vector<uint8_t> &decisions() const { return decisions_; }
  const std::vector<uint8_t> &decided() const { return decided_; }
  size_t errors(const std::vector<uint8_t> &sent, size_t first, size_t last, size_t &missing) const;

  // Error statistics over the run, for the loops that are live
  double code_error_rms() const;     // chips
  double timing_error_rms() const;   // baseband samples
  double carrier_error_rms() const;  // degrees of 2 phi
  uint64_t carrier_lock_losses() const { return carrier_.lock_losses(); }

 private:
  void end_half_symbol(double seconds);
  double chip_value(double position) const;
  double shaped_chip(double position, double adc_per_chip) const;

  RxSettings settings_;
  const RxSignal &signal_;
  RxLoops loops_;
  RxFloat carrier_;
  std::vector<double> step_response_;
  bool started_ = false;
  double baseband_rate_ = 0.0;

  // PRIMING
  int priming_ = 0;
  double prime_power_ = 0.0, prime_magnitude_ = 0.0;
  int prime_count_ = 0;

  // CARRIER
  double carrier_phase_ = 0.0;  // rad
  double doppler_hz_ = 0.0;

  // CODE
  double code_position_ = 0.0;  // chips, wrapped to the period
  double code_integrator_ = 0.0, code_rate_ = 0.0;  // half-chips per sample
  double aid_average_ = 0.0, aid_reference_ = 0.0;  // Hz
  std::complex<double> early_{0.0, 0.0}, late_{0.0, 0.0};

  // TIMING
  double position_ = 0.0;  // half-symbols
  double timing_integrator_ = 0.0, timing_offset_ = 0.0;  // half-symbols per sample
  int64_t half_ = 0;
  std::complex<double> prompt_sum_{0.0, 0.0};
  double previous_arm_ = 0.0;
  double mid_open_ = 0.0, mid_closed_ = 0.0;
  double gain_ = 1.0 / 256.0;
  bool have_previous_ = false;
  int64_t previous_half_ = 0;

  std::vector<uint8_t> decisions_, decided_;

  // ERROR STATISTICS
  double code_square_ = 0.0, timing_square_ = 0.0, carrier_square_ = 0.0;
  uint64_t code_count_ = 0, timing_count_ = 0, carrier_count_ = 0;
};

// Double-precision front end (mixer at the IF, the CIC and halfband response, noncoherent AGC)
// feeding a set of trackers on the same ADC samples
class RxReceiver {
 public:
  RxReceiver(const RxSettings &settings, const RxSignal &signal);

  RxTracker &add_tracker(const RxLoops &loops);
  std::vector<RxTracker> &trackers() { return trackers_; }

  // ADC sample k of the harness, in order from k = 0
  void adc(int value);

  // Starts every tracker at the next baseband sample
  void start() { start_pending_ = true; }

 private:
  RxSettings settings_;
  const RxSignal &signal_;
  std::vector<double> taps_;
  std::vector<std::complex<double>> history_;
  size_t newest_ = 0;
  uint64_t count_ = 0;
  double mixer_cycles_ = 0.0;

  double gain_ = 1.0;
  double window_sum_ = 0.0;
  int window_count_ = 0;

  bool start_pending_ = false;
  std::vector<RxTracker> trackers_;
};

// Band-limited step response of the front-end chain at the ADC rate, normalized to 1,
// indexed from 90 samples before the edge to 90 after it
std::vector<double> chain_step_response();

}  // namespace apd
