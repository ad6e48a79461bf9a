#include "dll_model.h"

#include <algorithm>
#include <cstdlib>

#include "fixed_point.h"

namespace apd {

namespace {

constexpr int kIdle = 0, kPnVerify = 3, kCarrierVerify = 6;
constexpr uint64_t kCloseDelay = 8;     // cycle u + 8
constexpr uint64_t kOutputDelay = 100;  // end of cycle u + 100, seen in u + 101

int64_t floor_divide(int64_t value, int shift) { return shift_floor(value, shift); }

}  // namespace

DllMode dll_mode_of_state(int state) {
  if (state >= kIdle && state <= kPnVerify) return DllMode::off;
  if (state <= kCarrierVerify) return DllMode::pull;
  return DllMode::track;
}

int dll_hold_shift(const DllConfig &config) {
  const int shift = static_cast<int>(config.pull_kp_shift) - static_cast<int>(config.pull_ki_shift) + 2;
  return std::max(0, std::min(20, shift));
}

uint64_t dll_wide_updates(const DllConfig &config) {
  return config.pull_wide == 0 ? 0 : uint64_t{1} << dll_hold_shift(config);
}

int dll_wide_gear(const DllConfig &config, uint64_t count) {
  if (count >= dll_wide_updates(config)) return 0;
  // The widest gear ends at 2^shift updates, and every later gear lasts as long as all before it
  const int widest = static_cast<int>(config.pull_wide);
  const int shift = std::max(0, dll_hold_shift(config) + 1 - widest);
  int gear = widest;
  for (uint64_t end = uint64_t{1} << shift; count >= end; end *= 2) --gear;
  return gear;
}

int dll_gear(const DllConfig &config, uint64_t ladder_count) {
  const uint64_t mark = (ladder_count >> dll_hold_shift(config)) + 2;
  int gear = 0;
  while ((mark >> (gear + 1)) != 0) ++gear;
  return gear;
}

int32_t dll_discriminator(uint64_t early_power, uint64_t late_power) {
  const uint64_t sum = early_power + late_power;
  if (sum == 0) return 0;
  const int64_t difference = static_cast<int64_t>(early_power) - static_cast<int64_t>(late_power);
  const uint64_t magnitude = static_cast<uint64_t>(difference < 0 ? -difference : difference);
  int zeros = 0;
  while (zeros < 41 && !((sum << zeros) >> 40 & 1)) ++zeros;
  const uint64_t mask41 = (uint64_t(1) << 41) - 1;
  const uint64_t divisor = ((sum << zeros) & mask41) >> 24;
  const uint64_t dividend = ((magnitude << zeros) & mask41) >> 24;
  uint64_t quotient = (dividend << 15) / divisor;
  if (quotient > 32767) quotient = 32767;
  return difference < 0 ? -static_cast<int32_t>(quotient) : static_cast<int32_t>(quotient);
}

void DllModel::clear() {
  early_re_ = early_im_ = late_re_ = late_im_ = 0;
  piece_samples_ = 0;
  early_power_ = late_power_ = 0;
  close_pending_ = false;
  busy_ = false;
  integrator_ = 0;
  committed_integrator_ = 0;
  smoothed_ = 0;
  settle_count_ = 0;
  hold_count_ = 0;
  ladder_count_ = 0;
  engaged_ = false;
  doppler_ref_ = 0;
  doppler_sum_ = 0;
  doppler_primed_ = false;
  aid_state_ = 0;
  loop_ = aid_ = status_integrator_ = 0;
  status_discriminator_ = 0;
  settled_ = false;
}

void DllModel::close_piece() {
  auto requantize = [this](int64_t x) {
    const int64_t y = shift_floor(x, static_cast<int>(config_.corr_shift));
    return y < -32768 ? -32768 : (y > 32767 ? 32767 : y);
  };
  const int64_t early_re = requantize(early_re_), early_im = requantize(early_im_);
  const int64_t late_re = requantize(late_re_), late_im = requantize(late_im_);
  const uint64_t limit = unsigned_max(40);
  early_power_ += static_cast<uint64_t>(early_re * early_re + early_im * early_im);
  late_power_ += static_cast<uint64_t>(late_re * late_re + late_im * late_im);
  if (early_power_ > limit) early_power_ = limit;
  if (late_power_ > limit) late_power_ = limit;
  early_re_ = early_im_ = late_re_ = late_im_ = 0;
  piece_samples_ = 0;
  ++pieces_;
}

void DllModel::update(DllMode mode, int32_t doppler, uint64_t early_power, uint64_t late_power) {
  const int32_t d = dll_discriminator(early_power, late_power);
  const bool track = mode == DllMode::track;
  const uint64_t hold = dll_wide_updates(config_) + (uint64_t{1} << dll_hold_shift(config_));
  const bool narrow = track && hold_count_ >= hold;
  const int wide_gear = dll_wide_gear(config_, hold_count_);
  int kp = static_cast<int>(config_.pull_kp_shift);
  int ki = static_cast<int>(config_.pull_ki_shift);
  if (wide_gear > 0) {
    ++wide_updates_;
    kp += wide_gear;
    ki = std::min(34, ki + 2 * wide_gear - 1);
  } else if (narrow) {
    const int gear = dll_gear(config_, ladder_count_);
    const int track_kp = static_cast<int>(config_.track_kp_shift), track_ki = static_cast<int>(config_.track_ki_shift);
    kp = kp > track_kp + gear ? kp - gear : track_kp;
    ki = ki > track_ki + 2 * gear ? ki - 2 * gear : track_ki;
  }
  if (hold_count_ < hold) ++hold_count_;
  if (!track) {
    ladder_count_ = 0;
  } else if (narrow && ladder_count_ < (uint64_t{1} << 24) - 1) {
    ++ladder_count_;
  }

  // Doppler mean
  const int64_t mean_before = floor_divide(doppler_sum_, 8);
  doppler_sum_ = doppler_primed_ ? doppler_sum_ + doppler - mean_before : static_cast<int64_t>(doppler) * 256;
  doppler_primed_ = true;
  const int64_t mean = floor_divide(doppler_sum_, 8);

  // Aiding and fold
  int64_t fold = 0;
  if (track) {
    if (!engaged_) {
      engaged_ = true;
      doppler_ref_ = mean;
      aid_state_ = 0;
    } else {
      const int64_t difference = mean - doppler_ref_;
      aid_state_ = saturate_signed(floor_divide(static_cast<int64_t>(config_.aid_ratio) * difference, 8), 36);
    }
  } else if (engaged_) {
    fold = aid_state_ * 4096;
    aid_state_ = 0;
    engaged_ = false;
  }

  // Loop filter
  integrator_ = saturate_signed(integrator_ + fold + (static_cast<int64_t>(d) << ki), 48);
  const int64_t loop = saturate_signed(floor_divide(integrator_ + (static_cast<int64_t>(d) << kp), 12), 36);

  // Settle detector
  smoothed_ = smoothed_ + d - floor_divide(smoothed_, 6);
  const int64_t level = floor_divide(smoothed_, 6);
  const bool quiet = std::llabs(level) < static_cast<int64_t>(config_.settle_thresh);
  settle_count_ = quiet ? (settle_count_ < 255 ? settle_count_ + 1 : 255) : 0;

  next_loop_ = loop;
  next_aid_ = aid_state_;
  next_integrator_ = integrator_ >> 12;
  next_full_integrator_ = integrator_;
  next_discriminator_ = d;
  next_settled_ = settle_count_ >= std::max<uint32_t>(config_.settle_len, 1);
  ++updates_;
}

void DllModel::edge(const DllInputs &in) {
  const uint64_t k = edge_++;
  const DllMode mode = dll_mode_of_state(in.state);

  if (mode == DllMode::off) {
    // A handover in PN_VERIFY loads the integrator and the loop output, which hold until pull-in
    const bool verify = in.state == kPnVerify;
    const bool keep = loaded_ && verify;
    const int64_t kept_integrator = committed_integrator_, kept_loop = loop_;
    clear();
    if (verify && in.handover) {
      loaded_ = true;
      integrator_ = committed_integrator_ = saturate_signed(in.handover_rate, 36) * 4096;
      loop_ = saturate_signed(in.handover_rate, 36);
    } else if (keep) {
      integrator_ = committed_integrator_ = kept_integrator;
      loop_ = kept_loop;
    } else {
      loaded_ = false;
    }
    return;
  }
  loaded_ = false;

  // Output edges of a running update, the settle flag one edge after the rest
  if (busy_ && k == output_edge_) {
    committed_integrator_ = next_full_integrator_;
    loop_ = next_loop_;
    aid_ = next_aid_;
    status_integrator_ = next_integrator_;
    status_discriminator_ = next_discriminator_;
  }
  if (busy_ && k == output_edge_ + 1) {
    settled_ = next_settled_;
    busy_ = false;
  }

  // Close of a half-symbol
  if (close_pending_ && k == close_edge_) {
    close_pending_ = false;
    const uint64_t early_power = early_power_, late_power = late_power_;
    early_power_ = late_power_ = 0;
    if (!busy_) {
      busy_ = true;
      output_edge_ = k + (kOutputDelay - kCloseDelay);
      update(mode, in.doppler, early_power, late_power);
    }
  }

  // Correlation
  if (in.valid && !in.slewing) {
    const int64_t early = in.early ? -1 : 1, late = in.late ? -1 : 1;
    const int64_t limit_high = (int64_t(1) << 23) - 1, limit_low = -(int64_t(1) << 23);
    auto accumulate = [&](int64_t &sum, int64_t term) {
      sum += term;
      sum = sum > limit_high ? limit_high : (sum < limit_low ? limit_low : sum);
    };
    accumulate(early_re_, early * in.re);
    accumulate(early_im_, early * in.im);
    accumulate(late_re_, late * in.re);
    accumulate(late_im_, late * in.im);
    ++piece_samples_;
    if (mode == DllMode::pull && piece_samples_ >= 48) close_piece();  // a track piece may be longer
  }
  if (in.hsym) {
    if (piece_samples_ > 0) close_piece();
    close_pending_ = true;
    close_edge_ = k + kCloseDelay;
  }
}

}  // namespace apd
