#include "codegen_model.h"

#include <algorithm>
#include <cmath>

#include "fixed_point.h"

namespace apd {

namespace {

const int64_t kCicTaps[13] = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
const int64_t kHalfbandTaps[15] = {-15, 0, 84, 0, -296, 0, 1251, 2048, 1251, 0, -296, 0, 84, 0, -15};

std::vector<int64_t> convolve(const std::vector<int64_t> &a, const std::vector<int64_t> &b) {
  std::vector<int64_t> out(a.size() + b.size() - 1, 0);
  for (size_t i = 0; i < a.size(); ++i)
    for (size_t j = 0; j < b.size(); ++j) out[i + j] += a[i] * b[j];
  return out;
}

std::vector<int64_t> upsample(const int64_t *taps, int count, int factor) {
  std::vector<int64_t> out((count - 1) * factor + 1, 0);
  for (int i = 0; i < count; ++i) out[i * factor] = taps[i];
  return out;
}

uint32_t lfsr_step(uint32_t state, uint32_t taps, uint32_t mask) {
  const uint32_t feedback = __builtin_parity(state & taps & mask);
  return ((state << 1) | feedback) & mask;
}

}  // namespace

CodegenConfig effective_config(const CodegenConfig &config) {
  CodegenConfig taken = config;
  taken.lfsr1_len = config.lfsr1_len > 19 ? 19 : config.lfsr1_len;
  taken.lfsr2_len = config.lfsr2_len > 19 ? 19 : config.lfsr2_len;
  taken.period = config.period < 3 ? 3 : config.period;
  return taken;
}

std::vector<uint8_t> lfsr_code(const CodegenConfig &requested) {
  const CodegenConfig config = effective_config(requested);
  const uint32_t length1 = config.lfsr1_len + 1, length2 = config.lfsr2_len + 1;
  const uint32_t mask1 = (1u << length1) - 1, mask2 = (1u << length2) - 1;
  uint32_t state1 = config.lfsr1_init & mask1, state2 = config.lfsr2_init & mask2;
  std::vector<uint8_t> chips(config.period);
  for (uint32_t j = 0; j < config.period; ++j) {
    const uint32_t out1 = (state1 >> (length1 - 1)) & 1;
    const uint32_t out2 = (state2 >> (length2 - 1)) & 1;
    chips[j] = static_cast<uint8_t>(out1 ^ (config.gold ? out2 : 0));
    state1 = lfsr_step(state1, config.lfsr1_taps, mask1);
    state2 = lfsr_step(state2, config.lfsr2_taps, mask2);
  }
  return chips;
}

std::vector<int32_t> chip_edge_table() {
  std::vector<int64_t> cic(kCicTaps, kCicTaps + 13);
  const auto response = convolve(convolve(cic, upsample(kHalfbandTaps, 15, 4)), upsample(kHalfbandTaps, 15, 8));
  int64_t total = 0;
  for (int64_t tap : response) total += tap;
  std::vector<int32_t> table(64, 0);
  for (int i = 0; i < 51; ++i) {
    int64_t partial = 0;
    for (int k = 0; k <= 90 + i; ++k) partial += response[k];
    const double value = 128.0 * (static_cast<double>(partial) / static_cast<double>(total) - 1.0);
    table[i] = static_cast<int32_t>(std::round(value));  // std::round breaks ties away from zero
  }
  return table;
}

CodegenModel::CodegenModel(const CodegenConfig &config)
    : config_(effective_config(config)), code_(lfsr_code(config)), table_(chip_edge_table()) {
  const uint64_t divisor = (config.chip_rate >> 28) & 0xfffff;
  half_chip_length_ = divisor > (1u << 14) ? static_cast<uint32_t>((1ull << 30) / divisor) : 0xffff;
  half_chips_ = 2 * config_.period;
  restart();
}

int CodegenModel::chip(int64_t half_chip) const {
  int64_t h = half_chip % half_chips_;
  if (h < 0) h += half_chips_;
  return code_[h / 2];
}

void CodegenModel::restart() {
  h_ = 2;
  acc_ = 0;
  carry_ = false;
  active_ = false;
  remaining_ = 0;
  previous_chip_ = 1;
}

int32_t CodegenModel::shaped_value(uint32_t h, uint64_t phase) const {
  const int64_t q = static_cast<int64_t>((phase >> 38) & 0x3ff);
  const int64_t p = 1024 * (h % 2) + q;
  const int64_t a = (p * half_chip_length_) >> 16;
  const int64_t b = ((2048 - p) * half_chip_length_) >> 16;
  const int64_t k = h / 2;
  const int period = static_cast<int>(config_.period);
  const int current = code_[k];
  const int before = code_[(k + period - 1) % period];
  const int after = code_[(k + 1) % period];
  int64_t m = 64;
  if (before != current && a < 64) m += table_[a];
  if (after != current && b < 64) m += table_[b];
  const int64_t value = current ? -m : m;
  return static_cast<int32_t>(value < -127 ? -127 : (value > 127 ? 127 : value));
}

void CodegenModel::edge(const CodegenInputs &in) {
  const bool advance_ready = edges_ >= kCodegenAdvanceReadyEdge;
  const uint64_t this_edge = edges_++;

  // COAST MEAN
  // The coast rate seen during this cycle is the mean before this edge. The weight of a new
  // sample is 2^-k after 2^k samples, down to 2^-20.
  const int64_t coast_seen = coast_rate_;
  coast_rate_ = shift_floor(mean_, kCoastMeanFloor);
  const bool clear_mean = in.idle || in.search;
  if (clear_mean) {
    mean_ = 0;
    mean_count_ = 0;
    mean_pending_ = false;
  } else if (mean_pending_ && this_edge == mean_edge_) {
    mean_pending_ = false;
    mean_count_ = std::min<uint64_t>(mean_count_ + 1, (uint64_t{1} << (kCoastMeanFloor + 1)) - 1);
    int shift = 0;
    while (shift < kCoastMeanFloor && (mean_count_ >> (shift + 1)) != 0) ++shift;
    const int64_t difference = mean_sample_ * (int64_t{1} << kCoastMeanFloor) - mean_;
    mean_ += shift_floor(difference, shift);
    ++mean_samples_;
  }

  // Output register shows the replica formed at the previous edge
  output_ = stage_;
  stage_.valid = false;
  if (output_.valid) {
    status_chip_ = output_.phase / 2;
    status_offset_ = output_.offset;
  }

  if (in.idle) {
    if (in.valid) {
      Replica r;
      r.valid = true;
      r.idle_sample = true;
      r.re = in.re;
      r.im = in.im;
      r.phase = 2;
      r.early = chip(3);
      r.prompt = chip(2);
      r.late = chip(1);
      r.shaped = shaped_value(2, 0);
      stage_ = r;
    }
    restart();
    return;
  }

  // SLEW ACCEPTANCE
  const bool was_active = active_;
  bool accept = in.slew_valid && !active_;

  // APPLY EDGE
  if (in.valid) {
    const int64_t offset = in.coast ? coast_seen : in.bin + in.loop + in.aid;
    if (in.locks_held && !in.coast && !clear_mean) {
      mean_pending_ = true;
      mean_edge_ = this_edge + kCoastMeanDelay;
      mean_sample_ = saturate_signed(offset, 36);
    }
    Replica r;
    r.valid = true;
    r.re = in.re;
    r.im = in.im;
    r.slewing = was_active;
    r.offset = offset;
    bool stepped = false;
    if (carry_) {
      if (was_active && !advance_) {
        ++absorbed_;
        if (--remaining_ == 0) active_ = false;
      } else {
        h_ = (h_ + 1) % half_chips_;
        stepped = true;
      }
    }
    r.step = stepped;
    r.phase = h_;
    r.early = chip(h_ + 1);
    r.prompt = chip(h_);
    r.late = chip(static_cast<int64_t>(h_) - 1);
    r.shaped = shaped_value(h_, acc_);
    r.nco_phase = acc_;
    const uint32_t chip_index = h_ / 2;
    r.epoch = chip_index == 0 && previous_chip_ != 0;
    previous_chip_ = chip_index;
    stage_ = r;

    int64_t increment = static_cast<int64_t>(config_.chip_rate) + offset;
    if (increment < 0) increment = 0;
    if (increment > static_cast<int64_t>(unsigned_max(48))) increment = static_cast<int64_t>(unsigned_max(48));
    const uint64_t sum = acc_ + static_cast<uint64_t>(increment);
    carry_ = (sum >> 48) & 1;
    acc_ = sum & unsigned_max(48);
  } else if (was_active && advance_ && advance_ready) {
    h_ = (h_ + 1) % half_chips_;
    ++advance_steps_;
    if (--remaining_ == 0) active_ = false;
  }

  if (accept) {
    ++accepted_;
    if (in.slew_count != 0) {
      active_ = true;
      advance_ = in.slew_advance;
      remaining_ = in.slew_count;
    }
  }
}

}  // namespace apd
