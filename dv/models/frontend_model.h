#pragma once

#include <cstdint>
#include <deque>
#include <vector>

namespace apd {

struct FrontendConfig {
  uint32_t if_word = 0;
  uint32_t agc_ref = 640;
  uint32_t agc_shift = 2;
  uint32_t vga_init = 128;
  bool vga_freeze = false;
  uint32_t settle_len = 2048;
};

struct BasebandSample {
  int32_t re = 0;
  int32_t im = 0;
};

// The newest entries of a sequence, indexed by their position in the whole sequence. Entries
// before index 0 read zero, and only the last 16 are kept.
class History {
 public:
  void push(int32_t value) { values_[count_++ % kDepth] = value; }
  int32_t at(int64_t index) const { return index < 0 ? 0 : values_.at(index % kDepth); }
  int64_t size() const { return count_; }

 private:
  static constexpr int64_t kDepth = 16;
  std::vector<int32_t> values_ = std::vector<int32_t>(kDepth, 0);
  int64_t count_ = 0;
};

// Bit-true front end, advanced one clock edge at a time. Edge 0 is the first rising edge with
// rst_n high. Before each edge the caller gives the ADC sample and Doppler word taken at that
// edge and the receive state of the cycle that ends at it.
class FrontendModel {
 public:
  FrontendModel();

  void edge(int32_t adc, int32_t doppler, bool idle, const FrontendConfig &config);

  // Register contents after the latest edge
  bool valid() const { return valid_; }
  const BasebandSample &sample() const { return output_; }
  uint32_t vga() const { return vga_; }
  uint32_t gain() const { return gain_; }
  uint32_t level() const { return level_; }
  bool settled() const { return settled_; }
  uint64_t outputs() const { return output_count_; }

  static int32_t sine(uint32_t address);
  static int32_t cosine(uint32_t address);

 private:
  void agc_window_end(const FrontendConfig &config);

  std::vector<int32_t> sine_table_;
  std::vector<int32_t> cosine_table_;

  uint64_t edge_ = 0;
  uint32_t phase_ = 0;       // P[k] for the current edge
  uint32_t next_phase_ = 0;  // P[k+1]

  History mixer_i_, mixer_q_;
  History cic_i_, cic_q_;
  History hb1_i_, hb1_q_;
  std::deque<BasebandSample> y3_;  // y3[y3_first_] onwards, until the gain stage takes them
  uint64_t y3_first_ = 0;

  // Output register and AGC
  bool valid_ = false;
  BasebandSample output_;
  std::deque<BasebandSample> output_pipe_;  // z[i] waiting for its valid edge
  uint64_t output_count_ = 0;
  uint32_t gain_ = 4096;
  uint32_t vga_ = 128;
  uint32_t level_ = 0;
  uint32_t good_count_ = 0;
  bool settled_ = false;
  uint64_t window_sum_ = 0;
  uint32_t window_count_ = 0;
  bool pending_ = false;  // window ended, update in flight
  uint64_t pending_edge_ = 0;  // V
  uint32_t pending_level_ = 0;
  uint32_t pending_gain_ = 0;
  bool pending_in_tolerance_ = false;
  bool last_valid_edge_ = false;
};

}  // namespace apd
