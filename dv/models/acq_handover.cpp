#include "acq_handover.h"

#include <algorithm>
#include <cmath>

namespace apd {

namespace {

int64_t round_half_up(double value) { return static_cast<int64_t>(std::floor(value + 0.5)); }

}  // namespace

double HandoverModel::fraction(double below, double peak, double above) {
  const double divisor = 2.0 * (2.0 * peak - below - above);
  if (divisor == 0.0) return 0.0;
  return std::clamp((above - below) / divisor, -0.5, 0.5);
}

double HandoverModel::predict(double time) const { return reference_ + drift_ * (time - reference_time_); }

int64_t HandoverModel::centre(double middle) const { return round_half_up(predict(middle)) - net_delay_; }

double HandoverModel::unwrap(double position, double prediction) const {
  const double period = static_cast<double>(config_.code_half_chips);
  if (period <= 0.0) return position;
  double difference = std::fmod(position - prediction, period);
  if (difference < -0.5 * period) difference += period;
  if (difference >= 0.5 * period) difference -= period;
  return prediction + difference;
}

void HandoverModel::detect(bool has_position, double peak, double middle) {
  if (!has_position) return;
  first_position_ = peak + static_cast<double>(net_delay_);
  first_time_ = middle;
  search_positions_ = 1;
  reference_ = first_position_;
  reference_time_ = middle;
}

bool HandoverModel::verify(bool crossed, bool has_position, double peak, double middle) {
  ++dwells_;
  if (crossed) ++crossings_;
  if (!crossed || !has_position) return false;
  const double position = unwrap(peak + static_cast<double>(net_delay_), predict(middle));

  // SEARCH RATE
  if (!retuned_) {
    if (search_positions_ == 0) {
      first_position_ = position;
      first_time_ = middle;
      search_positions_ = 1;
      reference_ = position;
      reference_time_ = middle;
      return false;
    }
    coarse_ = (position - first_position_) / (middle - first_time_);
    search_positions_ = 2;
    reference_ = position;
    reference_time_ = middle;
    drift_ = coarse_;
    return true;
  }

  // RATE IN USE
  if (rate_positions_ == 0) {
    rate_first_ = position;
    rate_first_time_ = middle;
  }
  ++rate_positions_;
  const double span = middle - rate_first_time_;
  const double minimum = static_cast<double>(config_.dwell_len) * config_.seg_len;
  residual_ = span >= minimum ? (position - rate_first_) / span : 0.0;
  reference_ = position;
  reference_time_ = middle;
  drift_ = residual_;
  return false;
}

void HandoverModel::retune(double first_sample) {
  reference_ = predict(first_sample);
  reference_time_ = first_sample;
  drift_ = 0.0;
  retuned_ = true;
}

int64_t HandoverModel::slew(double request, double steps) const {
  const double per_step = static_cast<double>(config_.dwell_len) * config_.seg_len / steps;
  const double offset = static_cast<double>(net_delay_);
  const int64_t period = config_.code_half_chips;
  auto reduce = [period](int64_t value) { return period > 0 ? ((value % period) + period) % period : value; };
  const int64_t first = reduce(round_half_up(predict(request) - offset));
  return reduce(round_half_up(predict(request + static_cast<double>(first) * per_step) - offset));
}

double HandoverModel::slew_end(double request, double steps) const {
  const double per_step = static_cast<double>(config_.dwell_len) * config_.seg_len / steps;
  return request + static_cast<double>(slew(request, steps)) * per_step;
}

}  // namespace apd
