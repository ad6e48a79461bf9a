#include "frontend_model.h"

#include <cmath>
#include <cstdlib>

#include "fixed_point.h"

namespace apd {

namespace {

const int32_t kCicTaps[13] = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
const int32_t kHalfbandTaps[15] = {-15, 0, 84, 0, -296, 0, 1251, 2048, 1251, 0, -296, 0, 84, 0, -15};

constexpr uint64_t kGainEdge = 51;   // edge 16i + 51 registers z[i]
constexpr uint64_t kValidEdge = 54;  // valid is high after edge 16i + 54

int32_t leading_one(uint32_t value) {
  int32_t index = 0;
  for (int32_t bit = 0; bit < 32; ++bit)
    if ((value >> bit) & 1) index = bit;
  return index;
}

// floor((sum + round) / 2^shift) over a history, zero before index 0
int32_t fir_output(const History &history, int64_t newest, const int32_t *taps, int count, int shift) {
  int64_t sum = 0;
  for (int i = 0; i < count; ++i) sum += static_cast<int64_t>(taps[i]) * history.at(newest - i);
  return static_cast<int32_t>(shift_round_half_up(sum, shift));
}

}  // namespace

int32_t FrontendModel::sine(uint32_t address) {
  return static_cast<int32_t>(std::lround(2047.0 * std::sin(2.0 * M_PI * (address + 0.5) / 4096.0)));
}

int32_t FrontendModel::cosine(uint32_t address) {
  return static_cast<int32_t>(std::lround(2047.0 * std::cos(2.0 * M_PI * (address + 0.5) / 4096.0)));
}

FrontendModel::FrontendModel() : sine_table_(4096), cosine_table_(4096) {
  for (uint32_t n = 0; n < 4096; ++n) {
    sine_table_[n] = sine(n);
    cosine_table_[n] = cosine(n);
  }
}

void FrontendModel::edge(int32_t adc, int32_t doppler, bool idle, const FrontendConfig &config) {
  const uint64_t k = edge_;
  const uint32_t word = config.if_word + static_cast<uint32_t>(doppler);

  // NCO AND MIXER
  phase_ = next_phase_;
  next_phase_ = phase_ + word;
  const uint32_t address = phase_ >> 20;
  mixer_i_.push(static_cast<int32_t>(shift_round_half_up(int64_t(adc) * cosine_table_[address], 9)));
  mixer_q_.push(static_cast<int32_t>(shift_round_half_up(-int64_t(adc) * sine_table_[address], 9)));

  // CIC AND HALFBANDS
  if (k % 4 == 3) {
    cic_i_.push(fir_output(mixer_i_, k, kCicTaps, 13, 7));
    cic_q_.push(fir_output(mixer_q_, k, kCicTaps, 13, 7));
    const int64_t j = cic_i_.size() - 1;
    if (j % 2 == 1) {
      hb1_i_.push(fir_output(cic_i_, j, kHalfbandTaps, 15, 12));
      hb1_q_.push(fir_output(cic_q_, j, kHalfbandTaps, 15, 12));
      const int64_t i = hb1_i_.size() - 1;
      if (i % 2 == 1) {
        BasebandSample y;
        y.re = fir_output(hb1_i_, i, kHalfbandTaps, 15, 12);
        y.im = fir_output(hb1_q_, i, kHalfbandTaps, 15, 12);
        y3_.push_back(y);
      }
    }
  }

  // AGC
  const bool counted = last_valid_edge_ && !idle;
  if (idle) {
    gain_ = 4096;
    vga_ = config.vga_init;
    window_sum_ = 0;
    window_count_ = 0;
    level_ = 0;
    good_count_ = 0;
    settled_ = false;
    pending_ = false;
  } else {
    if (pending_ && k == pending_edge_ + 2) {
      const int64_t reference = config.agc_ref;
      const int64_t error = reference - pending_level_;
      const int64_t half = reference / 2;
      const int64_t clamped = error < -half ? -half : (error > half ? half : error);
      const int32_t shift = leading_one(config.agc_ref) + static_cast<int32_t>(config.agc_shift);
      const int64_t delta = shift_floor(int64_t(gain_) * clamped, shift);
      int64_t next = int64_t(gain_) + delta;
      next = next < 256 ? 256 : (next > 65535 ? 65535 : next);
      pending_gain_ = static_cast<uint32_t>(next);
      pending_in_tolerance_ = std::llabs(error) <= reference / 8;
    }
    if (pending_ && k == pending_edge_ + 5) gain_ = pending_gain_;
    if (pending_ && k == pending_edge_ + 6) {
      bool moved = false;
      if (!config.vga_freeze) {
        if (pending_gain_ >= 4339 && vga_ < 255) {
          ++vga_;
          moved = true;
        } else if (pending_gain_ <= 3867 && vga_ > 0) {
          --vga_;
          moved = true;
        }
      }
      const bool in_tolerance = pending_in_tolerance_ && !moved;
      good_count_ = in_tolerance ? (good_count_ + 256 > 65535 ? 65535 : good_count_ + 256) : 0;
      settled_ = in_tolerance && good_count_ >= config.settle_len;
      pending_ = false;
    }
    if (counted) {
      window_sum_ += std::abs(output_.re) + std::abs(output_.im);
      if (++window_count_ == 256) {
        level_ = static_cast<uint32_t>(window_sum_ >> 8);
        pending_level_ = level_;
        pending_ = true;
        pending_edge_ = k - 1;
        window_sum_ = 0;
        window_count_ = 0;
      }
    }
  }

  // DIGITAL GAIN AND OUTPUT REGISTER
  if (k >= kGainEdge && (k - kGainEdge) % 16 == 0) {
    const uint64_t index = (k - kGainEdge) / 16;
    while (y3_first_ < index) {
      y3_.pop_front();
      ++y3_first_;
    }
    const BasebandSample &y = y3_.at(index - y3_first_);
    BasebandSample z;
    z.re = static_cast<int32_t>(saturate_signed(shift_round_half_up(int64_t(y.re) * gain_, 12), 12));
    z.im = static_cast<int32_t>(saturate_signed(shift_round_half_up(int64_t(y.im) * gain_, 12), 12));
    output_pipe_.push_back(z);
  }
  valid_ = k >= kValidEdge && (k - kValidEdge) % 16 == 0;
  if (valid_) {
    output_ = output_pipe_.front();
    output_pipe_.pop_front();
    ++output_count_;
  }
  last_valid_edge_ = valid_;
  ++edge_;
}

}  // namespace apd
