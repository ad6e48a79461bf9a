#include "acq_model.h"

#include "fixed_point.h"

namespace apd {

int32_t acq_requantize(int32_t value, uint32_t shift) {
  const int64_t rounding = shift > 0 ? (int64_t(1) << (shift - 1)) : 0;
  const int64_t shifted = shift_floor(value + rounding, static_cast<int>(shift));
  return static_cast<int32_t>(shifted < -7 ? -7 : (shifted > 7 ? 7 : shifted));
}

CellAddress cell_address(int k) {
  CellAddress address;
  address.instance = k >> 8;
  address.row = 8 * (k & 15) + ((k >> 5) & 7);
  address.lane = (k >> 4) & 1;
  return address;
}

int hypothesis_at(int instance, int row, int lane) {
  const int pass = row / 8, pair = row % 8;
  return 256 * instance + 16 * (2 * pair + lane) + pass;
}

void AcqModel::stored_sample(int32_t re, int32_t im, int prompt, bool step, uint32_t phase, uint64_t cycle) {
  if (step) {
    if (phase == 0 && have_step_phase_) code_span_ = last_step_phase_ + 1;
    last_step_phase_ = phase;
    have_step_phase_ = true;
  }
  if (segment_fill_ == 0) {
    uint32_t length = config_.seg_len;
    current_length_ = length < 32 ? 32 : (length > 64 ? 64 : length);
    current_shift_ = config_.input_shift;
    segment_first_sample_.push_back(sample_i_.size());
    segment_start_cycle_.push_back(cycle);
  }
  sample_i_.push_back(static_cast<int8_t>(acq_requantize(re, current_shift_)));
  sample_q_.push_back(static_cast<int8_t>(acq_requantize(im, current_shift_)));
  if (step) code_line_.push_back(static_cast<uint8_t>(prompt));
  steps_upto_.push_back(static_cast<uint32_t>(code_line_.size()));
  if (++segment_fill_ == current_length_) {
    segment_fill_ = 0;
    segment_by_cycle_[cycle] = static_cast<int>(segment_end_.size());
    segment_end_.push_back(cycle);
    segment_length_.push_back(current_length_);
  }
}

int AcqModel::segment_ending_at(uint64_t cycle) const {
  auto it = segment_by_cycle_.find(cycle);
  return it == segment_by_cycle_.end() ? -1 : it->second;
}

void AcqModel::coherent_sum(int segment, int k, int32_t &sum_i, int32_t &sum_q) const {
  sum_i = sum_q = 0;
  const uint64_t first = segment_first_sample_[segment];
  for (uint64_t n = first; n < first + segment_length_[segment]; ++n) {
    const int64_t index = static_cast<int64_t>(steps_upto_[n]) - 1 - k;
    const int bit = index >= 0 ? code_line_[index] : 0;
    sum_i += bit ? -sample_i_[n] : sample_i_[n];
    sum_q += bit ? -sample_q_[n] : sample_q_[n];
  }
}

const std::vector<uint32_t> &AcqModel::segment_energy(int segment) const {
  auto it = energy_cache_.find(segment);
  if (it != energy_cache_.end()) return it->second;
  std::vector<uint32_t> energy(kHypotheses);
  const uint64_t rounding = config_.energy_shift > 0 ? (uint64_t(1) << (config_.energy_shift - 1)) : 0;
  for (int k = 0; k < kHypotheses; ++k) {
    int32_t sum_i, sum_q;
    coherent_sum(segment, k, sum_i, sum_q);
    sum_i = static_cast<int32_t>(saturate_signed(sum_i, 10));
    sum_q = static_cast<int32_t>(saturate_signed(sum_q, 10));
    const uint64_t power = static_cast<uint64_t>(int64_t(sum_i) * sum_i + int64_t(sum_q) * sum_q);
    energy[k] = static_cast<uint32_t>((power + rounding) >> config_.energy_shift);
  }
  if (energy_cache_.size() > 8) energy_cache_.erase(energy_cache_.begin());
  return energy_cache_[segment] = energy;
}

void AcqModel::forget_code_span() {
  code_span_ = 0;
  have_step_phase_ = false;
}

// Window position x mapped into the line, or -1 where the window is cut
int AcqModel::window_hypothesis(int x) const {
  if (x >= 0 && x < kHypotheses) return x;
  const bool aliased = code_span_ > 0 && code_span_ <= static_cast<uint32_t>(kHypotheses);
  if (!aliased) return -1;
  return x < 0 ? x + static_cast<int>(code_span_) : x - static_cast<int>(code_span_);
}

void AcqModel::start_dwell(bool training, bool verify, int centre, int first_segment) {
  dwell_open_ = true;
  dwell_segments_ = 0;
  pending_ = DwellResult();
  pending_.training = training;
  pending_.verify = verify;
  pending_.centre = centre;
  pending_.first_segment = first_segment;
  window_.clear();
  for (int x = centre - 2; x <= centre + 2; ++x) {
    const int k = window_hypothesis(x);
    if (k >= 0) window_.insert(k);
  }
  const uint64_t product = (static_cast<uint64_t>(config_.thresh_mult) * floor_) >> 16;
  pending_.threshold = product > 0xffffffffull ? 0xffffffffull : product;
  pending_.floor_before = floor_;
}

void AcqModel::accumulate(int segment, bool first) {
  const auto &energy = segment_energy(segment);
  for (int k = 0; k < kHypotheses; ++k) {
    const uint64_t value = first ? energy[k] : cells_[k] + energy[k];
    cells_[k] = value > 0xffffffffull ? 0xffffffffull : value;
  }
  const uint32_t dwell = config_.dwell_len ? config_.dwell_len : 1;
  if (++dwell_segments_ == dwell) finish_dwell();
}

void AcqModel::finish_dwell() {
  DwellResult r = pending_;
  bool have_peak = false;
  for (int g = 0; g < 16; ++g)
    for (int s = 0; s < 16; ++s)
      for (int j = 0; j < 16; ++j) {
        const int k = 256 * g + 16 * j + s;
        const uint64_t a = cells_[k];
        r.sum += a;
        if (a > r.threshold) ++r.cross_count;
        const bool in_window = !r.verify || window_.count(k) != 0;
        if (in_window && (!have_peak || a > r.peak_energy)) {
          have_peak = true;
          r.peak_energy = a;
          r.peak_index = k;
        }
      }
  r.mean = r.sum >> 12;
  if (r.training) {
    floor_ = r.mean;
  } else {
    const int64_t difference = static_cast<int64_t>(r.mean) - static_cast<int64_t>(floor_);
    floor_ = static_cast<uint64_t>(static_cast<int64_t>(floor_) + shift_floor(difference, config_.floor_shift));
  }
  r.floor_after = floor_;
  r.crossed = !r.training && r.peak_energy > r.threshold;
  result_ = r;
  dwell_open_ = false;
}

}  // namespace apd
