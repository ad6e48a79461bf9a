#pragma once

#include <complex>
#include <cstdint>

namespace apd {

// Carrier loop settings in the units of the carrier recovery configuration, as real numbers
struct RxFloatConfig {
  double sweep_low = 0.0;   // Doppler LSB
  double sweep_high = 0.0;  // Doppler LSB
  double sweep_step = 0.0;  // Doppler LSB per update
  double pull_g1 = 0.0, pull_g2 = 0.0;
  double track_g1 = 0.0, track_g2 = 0.0, track_g3 = 0.0;
  int arm_shift = 3;
  double arm_ref = 8192.0;
  double coh_ref = 1109.0;
  int agc_fast_shift = 8;
  int agc_slow_shift = 11;
  int prelock_len = 256;
  int verify_len = 1024;
  double prelock_frac = 0.3;
  double lock_frac = 0.3;
  int settle_len = 2048;
};

enum class RxFloatState { pullin, sweep, verify, track };

// Double-precision carrier receiver: half-symbol arms, arm AGC, Costas discriminator, second
// and third order loop, sweep, lock detector and the carrier part of the receive sequence. Code
// and half-symbol timing are ideal, so the caller gives the despread prompt and the true
// half-symbol ends.
class RxFloat {
 public:
  explicit RxFloat(const RxFloatConfig &config);

  void start_sweep();
  void add(std::complex<double> prompt, bool ends_half_symbol);

  // Enters track with lock asserted at a given Doppler and arm gain, for a receiver that
  // starts from the true signal
  void start_track(double doppler, double gain);

  double doppler() const { return doppler_; }  // Doppler LSB
  RxFloatState state() const { return state_; }
  bool prelock() const { return prelock_; }
  bool lock() const { return lock_; }
  bool settled() const { return settled_; }
  double gain() const { return gain_; }
  uint64_t updates() const { return updates_; }
  uint64_t lock_losses() const { return lock_losses_; }

 private:
  void update(std::complex<double> arm);
  void enter(RxFloatState next);

  RxFloatConfig config_;
  RxFloatState state_ = RxFloatState::pullin;

  std::complex<double> sum_{0.0, 0.0};
  double gain_ = 1.0;

  double v1_ = 0.0, v2_ = 0.0;
  double v1_average_ = 0.0;
  int verify_updates_ = 0;
  double sweep_ = 0.0;
  int direction_ = 1;
  double doppler_ = 0.0;
  bool fold_pending_ = false;
  bool clear_pending_ = false;

  // LOCK DETECTOR
  double coherent_ = 0.0, total_ = 0.0;
  int dump_count_ = 0;
  bool prelock_ = false, lock_ = false, settled_ = false;
  int settle_count_ = 0;

  uint64_t updates_ = 0;
  uint64_t lock_losses_ = 0;
};

}  // namespace apd
