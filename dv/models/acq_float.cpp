#include "acq_float.h"

#include <algorithm>
#include <cmath>

namespace apd {

namespace {

constexpr size_t kLineKeep = 8192;

}  // namespace

AcqFloat::AcqFloat(const AcqFloatConfig &config)
    : config_(config),
      coherent_re_(kHypotheses, 0.0),
      coherent_im_(kHypotheses, 0.0),
      cells_(kHypotheses, 0.0),
      window_(2 * kHypotheses, 0.0) {
  if (config_.seg_len < 32) config_.seg_len = 32;
  if (config_.seg_len > 64) config_.seg_len = 64;
  if (config_.dwell_len < 1) config_.dwell_len = 1;
}

void AcqFloat::idle() {
  leave_search();
  training_pending_ = true;
  line_.clear();
  line_base_ = 0;
  steps_ = 0;
  line_ready_ = false;
  if (ready_after_ == UINT64_MAX) ready_after_ = 0;
}

void AcqFloat::enter_search(uint64_t cycle) {
  searching_ = true;
  if (ready_after_ != UINT64_MAX) ready_after_ = std::max(ready_after_, cycle);
}

void AcqFloat::leave_search() {
  searching_ = false;
  if (dwell_open_) {
    dwell_open_ = false;
    segment_used_ = false;
    segment_last_ = false;
  }
}

void AcqFloat::decided(uint64_t cycle) { ready_after_ = cycle; }

void AcqFloat::sample(double re, double im, bool prompt, bool step, uint64_t cycle) {
  // CODE LINE
  if (step) {
    line_.push_back(prompt ? -1.0 : 1.0);
    ++steps_;
    if (steps_ == kHypotheses && !line_ready_) {
      line_ready_ = true;
      line_ready_cycle_ = cycle;
    }
    if (line_.size() > 4 * kLineKeep) {
      const size_t drop = line_.size() - kLineKeep;
      line_.erase(line_.begin(), line_.begin() + static_cast<std::ptrdiff_t>(drop));
      line_base_ += drop;
    }
  }

  // SEGMENT START
  if (fill_ == 0) {
    segment_used_ = false;
    if (dwell_open_) {
      segment_used_ = true;
    } else if (searching_ && line_ready_ && cycle > line_ready_cycle_ && cycle > ready_after_) {
      dwell_open_ = true;
      training_ = training_pending_;
      dwell_done_ = 0;
      dwell_first_segment_ = segment_count_;
      segment_used_ = true;
    }
    segment_last_ = segment_used_ && dwell_done_ == config_.dwell_len - 1;
    groups_.clear();
  }

  // GROUP BY LINE POSITION
  const int64_t newest = static_cast<int64_t>(steps_) - 1;
  if (groups_.empty() || groups_.back().newest != newest) groups_.push_back({newest, 0.0, 0.0});
  groups_.back().re += re;
  groups_.back().im += im;

  if (++fill_ == config_.seg_len) segment_end(cycle);
}

void AcqFloat::correlate() {
  const int64_t top = groups_.back().newest;
  const int64_t span = top - groups_.front().newest;
  const int64_t length = kHypotheses + span;
  if (static_cast<int64_t>(window_.size()) < length) window_.resize(length);

  // window_[t] is the chip at line position top - t, and +1 before the line start
  for (int64_t t = 0; t < length; ++t) {
    const int64_t position = top - t;
    const int64_t index = position - static_cast<int64_t>(line_base_);
    window_[t] = (position < 0 || index < 0) ? 1.0 : line_[index];
  }

  // Blocks of hypotheses keep the partial sums in the first-level cache
  constexpr int kBlock = 256;
  for (int first = 0; first < kHypotheses; first += kBlock) {
    double block_re[kBlock] = {}, block_im[kBlock] = {};
    for (const Group &group : groups_) {
      const double *chips = window_.data() + (top - group.newest) + first;
      const double re = group.re, im = group.im;
      for (int k = 0; k < kBlock; ++k) {
        block_re[k] += re * chips[k];
        block_im[k] += im * chips[k];
      }
    }
    std::copy(block_re, block_re + kBlock, coherent_re_.begin() + first);
    std::copy(block_im, block_im + kBlock, coherent_im_.begin() + first);
  }
}

void AcqFloat::segment_end(uint64_t cycle) {
  fill_ = 0;
  ++segment_count_;
  if (!segment_used_) return;

  // NONCOHERENT ACCUMULATION
  correlate();
  const bool first = dwell_done_ == 0;
  for (int k = 0; k < kHypotheses; ++k) {
    const double power = coherent_re_[k] * coherent_re_[k] + coherent_im_[k] * coherent_im_[k];
    cells_[k] = first ? power : cells_[k] + power;
  }
  ++dwell_done_;
  if (!segment_last_) return;

  // DWELL EVALUATION
  AcqFloatDwell dwell;
  dwell.training = training_;
  dwell.first_segment = dwell_first_segment_;
  double sum = 0.0;
  for (int k = 0; k < kHypotheses; ++k) {
    sum += cells_[k];
    if (cells_[k] > dwell.peak) {
      dwell.peak = cells_[k];
      dwell.peak_index = k;
    }
  }
  dwell.mean = sum / kHypotheses;
  dwell.floor_before = floor_;
  dwell.threshold = config_.thresh_mult * floor_;
  dwell.detect = !training_ && dwell.peak > dwell.threshold;
  dwell.peak_over_floor = (!training_ && floor_ > 0.0) ? dwell.peak / floor_ : 0.0;
  floor_ = training_ ? dwell.mean : floor_ + (dwell.mean - floor_) / std::ldexp(1.0, config_.floor_shift);
  dwell.floor_after = floor_;

  // The engine decides about 16M + 60 cycles after the last sample, so two segments go unused
  dwell.decision_cycle = cycle + 16 * static_cast<uint64_t>(config_.seg_len) + 60;
  ready_after_ = config_.external_decisions ? UINT64_MAX : dwell.decision_cycle;
  if (training_) training_pending_ = false;
  dwell_open_ = false;
  segment_used_ = false;
  finished_.push_back(dwell);
}

std::vector<AcqFloatDwell> AcqFloat::take_dwells() {
  std::vector<AcqFloatDwell> out;
  out.swap(finished_);
  return out;
}

double gamma_q(int n, double x) {
  if (x <= 0.0) return 1.0;
  // Sum of the Poisson terms e^-x x^i / i! for i < n, in the log domain
  const double log_x = std::log(x);
  double largest = -INFINITY;
  for (int i = 0; i < n; ++i) largest = std::max(largest, -x + i * log_x - std::lgamma(i + 1.0));
  double sum = 0.0;
  for (int i = 0; i < n; ++i) sum += std::exp(-x + i * log_x - std::lgamma(i + 1.0) - largest);
  return std::min(1.0, std::exp(largest) * sum);
}

double cell_crossing(int dwell_len, double multiple) { return gamma_q(dwell_len, dwell_len * multiple); }

double multiple_for_cell_crossing(int dwell_len, double probability) {
  double low = 1.0, high = 64.0;
  for (int iteration = 0; iteration < 100; ++iteration) {
    const double middle = 0.5 * (low + high);
    if (cell_crossing(dwell_len, middle) > probability) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return 0.5 * (low + high);
}

}  // namespace apd
