#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "options.h"

namespace apd {

struct HoldinSettings {
  unsigned segment = 48;       // seg_len, M
  unsigned dwell = 15000;      // dwell_len, N
  unsigned input_shift = 7;
  unsigned holdin_shift = 10;
  unsigned energy_shift = 0;
  unsigned holdin_mult = 254;  // Q8.8
  unsigned misses = 2;         // holdin_misses
  unsigned hypotheses = 8;     // wrong code phases whose cells train the floor
};

// Settings from the register reset values, overridden by +holdin_* plusargs
HoldinSettings holdin_settings(const Plusargs& args);

// Hold-in of the acquisition engine, modelled from its document on the despread prompt of the
// RTL. The noise floor comes from search cells at wrong code phases on the same baseband, as a
// search on the signal would train it.
class HoldinMonitor {
 public:
  HoldinMonitor(const HoldinSettings& settings, std::vector<uint8_t> code);

  // Every baseband sample, with the received code position in chips at that sample
  void baseband(int re, int im, double code_position);
  // Every prompt with valid set
  void prompt(int re, int im, double now);

  unsigned dwells() const { return dwells_; }
  unsigned misses() const { return total_misses_; }
  unsigned longest_run() const { return longest_run_; }
  bool lost() const { return longest_run_ >= settings_.misses; }
  double floor() const { return floor_; }

  // Prints the dwell ratios and checks that no run of misses reached holdin_misses
  void report_and_check(double until) const;

 private:
  int requantize(int value, unsigned shift) const;
  void decide();

  struct Dwell {
    double energy;
    double end;
  };

  HoldinSettings settings_;
  std::vector<uint8_t> code_;
  std::vector<double> offsets_;

  // FLOOR
  std::vector<int64_t> cell_re_, cell_im_;
  std::vector<uint64_t> cell_energy_;
  unsigned floor_samples_ = 0, floor_segments_ = 0;
  bool floor_ready_ = false;
  double floor_ = 0.0;

  // HOLD-IN DWELLS
  int64_t piece_re_ = 0, piece_im_ = 0;
  uint64_t energy_ = 0;
  unsigned piece_samples_ = 0, pieces_ = 0;
  unsigned dwells_ = 0, run_ = 0, longest_run_ = 0, total_misses_ = 0;
  std::vector<Dwell> pending_;
  std::vector<double> ratios_, ends_;
};

}  // namespace apd

namespace apd {

// Rate and phase at the start of pull-in after the code-rate handover, from the case file named
// by +handover_case, with the sign of the rate error from +handover_sign. The phase error is given the
// sign that adds to the drift of the rate error.
bool handover_start(const Plusargs& args, double& rate_error, double& code_start);

}  // namespace apd
