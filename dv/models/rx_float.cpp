#include "rx_float.h"

#include <algorithm>
#include <cmath>

namespace apd {

namespace {

constexpr double kPullBound = 131072.0;  // V1 in the second-order states, Doppler LSB

}  // namespace

RxFloat::RxFloat(const RxFloatConfig &config) : config_(config) {}

void RxFloat::start_sweep() { enter(RxFloatState::sweep); }

void RxFloat::start_track(double doppler, double gain) {
  enter(RxFloatState::track);
  prelock_ = lock_ = true;
  fold_pending_ = clear_pending_ = false;
  v1_ = v2_ = 0.0;
  sweep_ = doppler;
  doppler_ = doppler;
  gain_ = gain;
  sum_ = {0.0, 0.0};
}

void RxFloat::add(std::complex<double> prompt, bool ends_half_symbol) {
  sum_ += prompt;
  if (!ends_half_symbol) return;
  const std::complex<double> arm = sum_;
  sum_ = {0.0, 0.0};
  update(arm);
}

void RxFloat::enter(RxFloatState next) {
  if (next == RxFloatState::sweep) {
    fold_pending_ = true;
    prelock_ = lock_ = settled_ = false;
    coherent_ = total_ = 0.0;
    dump_count_ = 0;
    settle_count_ = 0;
  }
  if (next == RxFloatState::verify || next == RxFloatState::track) {
    coherent_ = total_ = 0.0;
    dump_count_ = 0;
  }
  if (next == RxFloatState::track) {
    v1_ = v1_average_;
    v2_ = 0.0;
  }
  state_ = next;
}

void RxFloat::update(std::complex<double> arm) {
  ++updates_;

  // NORMALIZED ARMS
  const double scale = gain_ / std::ldexp(1.0, config_.arm_shift);
  const double in_phase = arm.real() * scale;
  const double quadrature = arm.imag() * scale;
  const bool coherent = prelock_ || state_ == RxFloatState::verify || state_ == RxFloatState::track;
  const double error = in_phase * quadrature / 16384.0;

  // LOOP FILTER AND SWEEP
  if (state_ == RxFloatState::pullin) {
    v1_ = v2_ = sweep_ = 0.0;
    direction_ = 1;
    doppler_ = 0.0;
  } else {
    if (clear_pending_) {
      v1_ = v2_ = 0.0;
      clear_pending_ = false;
    }
    if (fold_pending_) {
      sweep_ += v1_;
      v1_ = v2_ = 0.0;
      fold_pending_ = false;
    }
    double output;
    if (state_ == RxFloatState::track) {
      v2_ += config_.track_g3 * error;
      v1_ += config_.track_g2 * error + v2_;
      output = v1_ + config_.track_g1 * error;
    } else {
      v1_ = std::min(std::max(v1_ + config_.pull_g2 * error, -kPullBound), kPullBound);
      v2_ = 0.0;
      output = v1_ + config_.pull_g1 * error;
    }

    // V1 AVERAGE OVER VERIFICATION
    if (state_ == RxFloatState::verify) {
      ++verify_updates_;
      const int weight_shift = std::min(static_cast<int>(std::log2(verify_updates_)), 12);
      v1_average_ += (v1_ - v1_average_) * std::ldexp(1.0, -weight_shift);
    } else {
      verify_updates_ = 0;
    }
    if (state_ == RxFloatState::sweep && !prelock_ && !lock_) {
      if (direction_ > 0) {
        if (sweep_ + config_.sweep_step > config_.sweep_high) {
          direction_ = -1;
          sweep_ -= config_.sweep_step;
        } else {
          sweep_ += config_.sweep_step;
        }
      } else {
        if (sweep_ - config_.sweep_step < config_.sweep_low) {
          direction_ = 1;
          sweep_ += config_.sweep_step;
        } else {
          sweep_ -= config_.sweep_step;
        }
      }
    }
    doppler_ = sweep_ + output;
  }

  // ARM AGC
  const double power = coherent ? in_phase * in_phase - quadrature * quadrature
                                : in_phase * in_phase + quadrature * quadrature;
  const double reference = coherent ? config_.coh_ref : config_.arm_ref;
  const int shift = state_ == RxFloatState::track ? config_.agc_slow_shift : config_.agc_fast_shift;
  gain_ += gain_ * (reference - power / 1024.0) * std::ldexp(1.0, -(shift + 13));
  gain_ = std::min(std::max(gain_, 1.0 / 256.0), 16.0);

  if (state_ == RxFloatState::pullin) return;

  // LOCK DETECTOR AND RECEIVE SEQUENCE
  coherent_ += in_phase * in_phase - quadrature * quadrature;
  total_ += in_phase * in_phase + quadrature * quadrature;
  ++dump_count_;
  const bool searching = state_ == RxFloatState::sweep;
  const int length = searching ? config_.prelock_len : config_.verify_len;
  if (dump_count_ >= length) {
    const double fraction = searching ? config_.prelock_frac : config_.lock_frac;
    const bool pass = coherent_ > fraction * total_;
    coherent_ = total_ = 0.0;
    dump_count_ = 0;
    if (searching) {
      if (pass) {
        prelock_ = true;
        enter(RxFloatState::verify);
      }
    } else if (pass) {
      prelock_ = lock_ = true;
      if (state_ == RxFloatState::verify) enter(RxFloatState::track);
    } else {
      if (lock_) ++lock_losses_;
      clear_pending_ = !lock_;
      enter(RxFloatState::sweep);
    }
  }

  if (state_ == RxFloatState::track && lock_) {
    settle_count_ = std::min(settle_count_ + 1, config_.settle_len);
  } else {
    settle_count_ = 0;
  }
  settled_ = settle_count_ >= config_.settle_len;
}

}  // namespace apd
