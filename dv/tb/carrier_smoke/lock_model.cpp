#include "lock_model.h"

#include <algorithm>
#include <cstdlib>

namespace apd {

namespace {

int64_t saturate(int64_t value, int bits) {
  const int64_t high = (int64_t{1} << (bits - 1)) - 1;
  return std::max(-high - 1, std::min(high, value));
}

int64_t saturate_unsigned(int64_t value, int bits) {
  return std::max<int64_t>(0, std::min((int64_t{1} << bits) - 1, value));
}

}  // namespace

const char* phase_name(LockModel::Phase phase) {
  switch (phase) {
    case LockModel::Phase::kVerify: return "verify";
    case LockModel::Phase::kSecondVerify: return "second verify";
    case LockModel::Phase::kMonitor: return "monitor";
    default: return "idle";
  }
}

// Sample k of the half-symbol goes to the first part while k < L >> 1
void LockModel::add_prompt(int re, int im) {
  const int first = count_ < (last_count_ >> 1) ? 0 : 2;
  parts_[first] = saturate(parts_[first] + re, 32);
  parts_[first + 1] = saturate(parts_[first + 1] + im, 32);
  count_ = std::min<uint32_t>(count_ + 1, 65535);
}

LockModel::Outcome LockModel::update(bool coherent, bool settled) {
  // ARM NORMALIZATION
  const int shift = settings_.arm_shift;
  const int64_t round = shift > 0 ? int64_t{1} << (shift - 1) : 0;
  const int64_t gain_high = gain_ >> 8;
  int64_t normalized[4];
  for (int part = 0; part < 4; ++part) {
    const int64_t shifted = saturate((parts_[part] + round) >> shift, 16);
    normalized[part] = saturate((shifted * gain_high + 2048) >> 12, 16);
    parts_[part] = 0;
  }
  last_count_ = count_;
  count_ = 0;
  const int64_t i = saturate(normalized[0] + normalized[2], 16);
  const int64_t q = saturate(normalized[1] + normalized[3], 16);

  // AGC
  const int64_t power = coherent ? i * i - q * q : i * i + q * q;
  const int64_t reference = coherent ? settings_.coh_ref : settings_.arm_ref;
  const int64_t error = saturate(reference - (power >> 10), 17);
  const int agc_shift = settled ? settings_.agc_slow_shift : settings_.agc_fast_shift;
  const int64_t next_gain = static_cast<int64_t>(gain_) + ((gain_high * error) >> (agc_shift + 5));
  gain_ = static_cast<uint32_t>(std::max<int64_t>(1 << 12, std::min<int64_t>((1 << 24) - 1, next_gain)));

  // LONG DUMP
  if (phase_ == Phase::kIdle) return Outcome{};
  coherent_sum_ = saturate(coherent_sum_ + i * i - q * q, 48);
  total_sum_ = saturate_unsigned(total_sum_ + i * i + q * q, 48);
  turn_sum_ = saturate(turn_sum_ + normalized[0] * normalized[3] - normalized[1] * normalized[2], 50);
  dot_sum_ = saturate(dot_sum_ + normalized[0] * normalized[2] + normalized[1] * normalized[3], 50);
  const int length = std::max(1, settings_.verify_len);
  if (++dump_updates_ < length) return Outcome{};
  return evaluate();
}

void LockModel::start_verify() {
  phase_ = Phase::kVerify;
  clear_dump();
}

void LockModel::clear_dump() {
  dump_updates_ = 0;
  coherent_sum_ = total_sum_ = turn_sum_ = dot_sum_ = 0;
}

LockModel::Outcome LockModel::evaluate() {
  Outcome outcome;
  outcome.ended = true;
  outcome.phase = phase_;
  if (total_sum_ != 0) {
    outcome.ratio = static_cast<double>(coherent_sum_) / static_cast<double>(total_sum_);
    outcome.metric = std::max(-32767.0, std::min(32767.0, 32768.0 * outcome.ratio));
  }

  // Ratio, half-ratio and false-lock tests
  const int64_t fraction = settings_.lock_frac;
  const bool ratio_pass = 256 * coherent_sum_ > fraction * total_sum_;
  const bool half_pass = 512 * coherent_sum_ > fraction * total_sum_;
  const bool turn_pass = dot_sum_ > 0 && 64 * std::llabs(turn_sum_) <= settings_.falselock_frac * dot_sum_;

  switch (phase_) {
    case Phase::kVerify:
    case Phase::kSecondVerify:
      if (ratio_pass && turn_pass) {
        outcome.prelock = outcome.lock = true;
        phase_ = Phase::kMonitor;
      } else if (!ratio_pass && half_pass && phase_ == Phase::kVerify) {
        outcome.prelock = true;
        outcome.retry = true;
        phase_ = Phase::kSecondVerify;
      } else {
        outcome.falselock = ratio_pass;
        phase_ = Phase::kIdle;
      }
      break;
    case Phase::kMonitor:
      outcome.prelock = outcome.lock = ratio_pass;
      break;
    default:
      break;
  }
  clear_dump();
  return outcome;
}

}  // namespace apd
