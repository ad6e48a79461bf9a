#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace apd {

struct AcqFloatConfig {
  int seg_len = 48;         // M, samples per coherent segment
  int dwell_len = 8;        // N, segments per dwell
  double thresh_mult = 1.0;  // T = thresh_mult * F
  int floor_shift = 3;      // floor recursion gain 2^-floor_shift
  bool external_decisions = false;  // next dwell waits for decided(), not the estimated decision
};

struct AcqFloatDwell {
  bool training = false;
  bool detect = false;
  int peak_index = 0;
  double peak = 0.0;
  double mean = 0.0;
  double floor_before = 0.0;
  double floor_after = 0.0;
  double threshold = 0.0;
  double peak_over_floor = 0.0;  // peak / floor_before, 0 for a training dwell
  uint64_t first_segment = 0;
  uint64_t decision_cycle = 0;
};

// Double-precision acquisition engine with search dwells over 4096 half-chip hypotheses and a
// recursive noise floor. Stored samples go in one at a time with the cycle they were stored in.
class AcqFloat {
 public:
  static constexpr int kHypotheses = 4096;

  explicit AcqFloat(const AcqFloatConfig &config);

  // Receive-state events
  void idle();                       // any cycle in IDLE
  void enter_search(uint64_t cycle);  // entry into PN_SEARCH
  void leave_search();               // any other state, an open dwell is abandoned
  void decided(uint64_t cycle);       // decision cycle of the engine that runs beside the model

  void sample(double re, double im, bool prompt, bool step, uint64_t cycle);

  // Dwells completed since the last call, in order
  std::vector<AcqFloatDwell> take_dwells();

  double floor() const { return floor_; }
  const std::vector<double> &cells() const { return cells_; }
  uint64_t segments() const { return segment_count_; }

 private:
  void segment_end(uint64_t cycle);
  void correlate();

  AcqFloatConfig config_;

  // Code line, +1 or -1 per stored step since the last restart
  std::vector<double> line_;
  size_t line_base_ = 0;  // line position of line_[0]
  uint64_t steps_ = 0;

  // Segment in collection, grouped by the newest line index
  struct Group {
    int64_t newest;  // h(n) - 1
    double re, im;
  };
  std::vector<Group> groups_;
  int fill_ = 0;
  uint64_t segment_count_ = 0;
  bool segment_used_ = false;
  bool segment_last_ = false;

  // Dwell state
  bool searching_ = false;
  bool dwell_open_ = false;
  int dwell_done_ = 0;
  bool training_pending_ = true;
  bool training_ = true;
  uint64_t dwell_first_segment_ = 0;
  uint64_t ready_after_ = 0;      // a dwell may start only at a segment that begins after this cycle
  uint64_t line_ready_cycle_ = 0;
  bool line_ready_ = false;

  std::vector<double> coherent_re_, coherent_im_;
  std::vector<double> cells_;
  std::vector<double> window_;
  double floor_ = 0.0;
  std::vector<AcqFloatDwell> finished_;
};

// Upper regularized incomplete gamma function Q(n, x) for integer n >= 1
double gamma_q(int n, double x);

// Cell-crossing probability of noise alone, and its inverse, for an N-segment cell over its mean
double cell_crossing(int dwell_len, double multiple);
double multiple_for_cell_crossing(int dwell_len, double probability);

}  // namespace apd
