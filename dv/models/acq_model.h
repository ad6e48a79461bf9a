#pragma once

#include <cstdint>
#include <map>
#include <set>
#include <vector>

namespace apd {

struct AcqConfig {
  uint32_t seg_len = 48;
  uint32_t dwell_len = 8;
  uint32_t energy_shift = 0;
  uint32_t input_shift = 4;
  uint32_t thresh_mult = 87585;  // Q8.16
  uint32_t floor_shift = 3;
  uint32_t verify_a = 2, verify_b = 3;
  uint32_t holdin_misses = 4;
  int64_t bin_step = 0;
  uint32_t bin_count = 1;
  uint32_t code_blocks = 1;
  uint32_t holdin_shift = 4;
  uint32_t holdin_mult = 320;
};

constexpr int kHypotheses = 4096;

// Requantization to -7..+7 with round half up
int32_t acq_requantize(int32_t value, uint32_t shift);

// Cell position of a hypothesis in the sixteen register files
struct CellAddress {
  int instance;
  int row;
  int lane;
};
CellAddress cell_address(int hypothesis);
int hypothesis_at(int instance, int row, int lane);

struct DwellResult {
  bool training = false;
  bool verify = false;
  int centre = 0;
  uint64_t threshold = 0;
  int peak_index = 0;
  uint64_t peak_energy = 0;
  uint32_t cross_count = 0;
  uint64_t sum = 0;
  uint64_t mean = 0;
  uint64_t floor_before = 0;
  uint64_t floor_after = 0;
  bool crossed = false;  // maximum above the threshold
  int first_segment = 0;
};

// Bit-true acquisition correlator and noncoherent accumulator
class AcqModel {
 public:
  explicit AcqModel(const AcqConfig &config) : config_(config), cells_(kHypotheses, 0) {}

  // Settings change between dwells, as the host does through the shadow registers
  void set_config(const AcqConfig &config) { config_ = config; }

  // A replica word with valid set and slewing clear
  void stored_sample(int32_t re, int32_t im, int prompt, bool step, uint32_t phase, uint64_t cycle);

  // The engine measures 2P from the phase of the stored steps and forgets it in IDLE
  void forget_code_span();
  uint32_t code_span() const { return code_span_; }
  int window_hypothesis(int x) const;

  // Segment whose last sample was presented in this cycle, or -1
  int segment_ending_at(uint64_t cycle) const;
  int segments() const { return static_cast<int>(segment_end_.size()); }
  uint64_t segment_end_cycle(int segment) const { return segment_end_[segment]; }
  uint32_t segment_length(int segment) const { return segment_length_[segment]; }
  uint64_t segment_start_cycle(int segment) const { return segment_start_cycle_[segment]; }
  const std::vector<uint32_t> &segment_energy(int segment) const;

  // Noncoherent accumulation of one used segment
  void start_dwell(bool training, bool verify, int centre, int first_segment);
  void accumulate(int segment, bool first);
  bool dwell_open() const { return dwell_open_; }
  bool dwell_training() const { return pending_.training; }
  uint32_t dwell_segments() const { return dwell_segments_; }

  // The supervisor left the state in mid-dwell: no decision, and the floor is kept
  void abandon_dwell() { dwell_open_ = false; }
  uint64_t cell(int hypothesis) const { return cells_[hypothesis]; }
  uint64_t floor() const { return floor_; }
  const DwellResult &last_result() const { return result_; }

  // Coherent sums of a segment for one hypothesis, for diagnostics
  void coherent_sum(int segment, int hypothesis, int32_t &sum_i, int32_t &sum_q) const;

 private:
  void finish_dwell();

  AcqConfig config_;

  // Stored samples
  std::vector<int8_t> sample_i_, sample_q_;
  std::vector<uint32_t> steps_upto_;  // h(n)
  std::vector<uint8_t> code_line_;    // c
  uint32_t segment_fill_ = 0;
  uint32_t current_length_ = 0;
  uint32_t current_shift_ = 0;  // input shift, taken at the first sample of a segment
  std::vector<uint64_t> segment_end_;
  std::vector<uint64_t> segment_first_sample_;
  std::vector<uint64_t> segment_start_cycle_;
  std::vector<uint32_t> segment_length_;
  std::map<uint64_t, int> segment_by_cycle_;
  mutable std::map<int, std::vector<uint32_t>> energy_cache_;

  // Code span
  uint32_t code_span_ = 0;
  uint32_t last_step_phase_ = 0;
  bool have_step_phase_ = false;

  // Accumulation and evaluation
  std::vector<uint64_t> cells_;
  bool dwell_open_ = false;
  uint32_t dwell_segments_ = 0;
  DwellResult pending_;
  std::set<int> window_;
  DwellResult result_;
  uint64_t floor_ = 0;
};

}  // namespace apd
