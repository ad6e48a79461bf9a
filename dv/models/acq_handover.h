#pragma once

#include <cstdint>

namespace apd {

struct HandoverConfig {
  int seg_len = 48;          // M
  int dwell_len = 15000;     // N
  int verify_a = 2;
  int verify_b = 3;
  int64_t code_half_chips = 2046;  // 2P, 0 for a code of more than 2048 chips
  int window_half = 12;            // verify window from centre - 12 to centre + 12
};

// Double-precision code-rate handover of the acquisition engine. Positions are in half-chips in
// the frame of the detection dwell (hypothesis plus fraction plus the net delay of the slews
// since then), times in baseband samples from the first sample of the detection dwell, and
// drifts and rates in half-chips per sample. A positive drift means that the replica runs ahead
// of the received code.
class HandoverModel {
 public:
  explicit HandoverModel(const HandoverConfig &config) : config_(config) {}

  // Fraction of the peak from the cell below, the peak cell and the cell above
  static double fraction(double below, double peak, double above);

  // Detection dwell with its peak hypothesis plus fraction, which may be missing
  void detect(bool has_position, double peak, double middle);

  // Centre hypothesis of a verify dwell, before the alias rule of the window
  int64_t centre(double middle) const;
  double predict(double time) const;

  // One verify dwell with its peak hypothesis plus fraction, which is moved into the frame and
  // unwrapped against the prediction. Returns true when the dwell gave the second position at
  // the search rate, so the rate in use changes by retune_rate() from retune().
  bool verify(bool crossed, bool has_position, double peak, double middle);

  // A slew accepted during verify (a recentre of a long code), delays positive
  void slewed(int64_t delay) { net_delay_ += delay; }

  // The rate in use changes by -coarse drift from the first sample at the new rate
  void retune(double first_sample);

  bool passed() const { return crossings_ >= config_.verify_a; }
  bool failed() const { return !passed() && crossings_ + (config_.verify_b - dwells_) < config_.verify_a; }
  bool retuned() const { return retuned_; }
  double retune_rate() const { return retuned_ ? -coarse_ : 0.0; }

  // Residual drift at the rate in use and the change of rate it gives (0 below the minimum span)
  double residual_drift() const { return residual_; }
  double residual_rate() const { return -residual_; }

  // Delay of the final slew for a request at time request, with steps half-chip steps counted in
  // the last verify dwell, and the time at which that slew ends
  int64_t slew(double request, double steps) const;
  double slew_end(double request, double steps) const;

 private:
  double unwrap(double position, double prediction) const;

  HandoverConfig config_;
  int dwells_ = 0;
  int crossings_ = 0;
  int64_t net_delay_ = 0;

  // Positions at the search rate
  int search_positions_ = 0;
  double first_position_ = 0.0, first_time_ = 0.0;
  double coarse_ = 0.0;
  bool retuned_ = false;

  // Positions at the rate in use after the retune
  int rate_positions_ = 0;
  double rate_first_ = 0.0, rate_first_time_ = 0.0;
  double residual_ = 0.0;

  // Prediction p(t) = reference + drift (t - reference time)
  double reference_ = 0.0, reference_time_ = 0.0, drift_ = 0.0;
};

}  // namespace apd
