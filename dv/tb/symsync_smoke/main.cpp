#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../../../sw/include/apd_regs.h"
#include "Vapd_symsync.h"
#include "verilated.h"

namespace {

constexpr double kSampleRate = 1e9 / 3.0 / 16.0;
constexpr int kSlotCycles = 16;

enum RxState {
  kIdle = 0,
  kPnVerify = 3,
  kCodePullin = 4,
  kCarrierSweep = 5,
  kCarrierTrack = 7,
  kSymbolSync = 8,
  kDataValid = 9
};

// PLUSARGS
std::map<std::string, std::string> g_args;
bool g_trace = false;

double arg_double(const std::string& key, double fallback) {
  auto it = g_args.find(key);
  return it == g_args.end() ? fallback : std::atof(it->second.c_str());
}

std::string arg_string(const std::string& key, const std::string& fallback) {
  auto it = g_args.find(key);
  return it == g_args.end() ? fallback : it->second;
}

// PACKED STRUCT WRITER
template <size_t Words>
class Packer {
 public:
  explicit Packer(int total_bits) : position_(total_bits) {}
  void field(uint64_t value, int width) {
    position_ -= width;
    for (int bit = 0; bit < width; ++bit) {
      int index = position_ + bit;
      uint32_t mask = 1u << (index % 32);
      if ((value >> bit) & 1) {
        words_[index / 32] |= mask;
      } else {
        words_[index / 32] &= ~mask;
      }
    }
  }
  uint32_t words_[Words] = {};
  int position_;
};

#define RESET_FIELD(reg, field) \
  static_cast<int>((APD_##reg##_RESET & APD_##reg##_##field##_MASK) >> APD_##reg##_##field##_SHIFT)

// Defaults are the design-point settings, read from the register reset values.
struct Config {
  uint32_t hsym_rate;
  int timing_kp_shift = RESET_FIELD(SS_LOOP_GAIN, TIMING_KP_SHIFT);
  int timing_ki_shift = RESET_FIELD(SS_LOOP_GAIN, TIMING_KI_SHIFT);
  int dttl_kp_shift = RESET_FIELD(SS_LOOP_GAIN, DTTL_KP_SHIFT);
  int dttl_ki_shift = RESET_FIELD(SS_LOOP_GAIN, DTTL_KI_SHIFT);
  int dttl_window = RESET_FIELD(SS_DTTL, DTTL_WINDOW);
  int arm_shift = RESET_FIELD(SS_DTTL, ARM_SHIFT);
  int settle_len = RESET_FIELD(SS_SETTLE, SETTLE_LEN);
  int settle_thresh = RESET_FIELD(SS_SETTLE, SETTLE_THRESH);
  int scan_len = RESET_FIELD(SS_SCAN, SCAN_LEN);
  int notrans_len = RESET_FIELD(SS_SCAN, NOTRANS_LEN);
  int lock_shift = RESET_FIELD(SS_LOCK, LOCK_SHIFT);
  int lock_thresh = RESET_FIELD(SS_LOCK, LOCK_THRESH);
  int ambig_len = RESET_FIELD(SS_AMBIGUITY, AMBIG_LEN);
  int ambig_margin = RESET_FIELD(SS_AMBIGUITY, AMBIG_MARGIN);
  int amp_ref = RESET_FIELD(SS_AMPLITUDE, AMP_REF);
  int amp_shift = RESET_FIELD(SS_AMPLITUDE, AMP_SHIFT);
};

// Strong-signal settings (60 dB-Hz column of the unit document)
Config strong_signal() {
  Config c;
  c.timing_kp_shift = 14;
  c.timing_ki_shift = 24;
  c.dttl_kp_shift = 5;
  c.dttl_ki_shift = 14;
  c.settle_len = 512;
  c.settle_thresh = 10890;
  c.scan_len = 64;
  c.notrans_len = 512;
  c.lock_shift = 8;
  c.lock_thresh = 16;
  c.ambig_len = 64;
  c.ambig_margin = 16;
  c.dttl_window = 2;
  c.arm_shift = 4;
  c.amp_ref = 16;
  c.amp_shift = 3;
  return c;
}

// SIGNAL MODEL
class Stimulus {
 public:
  Stimulus(double symbol_rate, double offset_fraction, double cn0_dbhz, uint32_t seed)
      : half_length_(kSampleRate / symbol_rate / 2.0),
        start_(offset_fraction * half_length_),
        rng_(seed) {
    double snr = std::pow(10.0, cn0_dbhz / 10.0) / kSampleRate;
    amplitude_ = arg_double("amplitude", amplitude_);
    noise_sigma_ = cn0_dbhz > 0 ? amplitude_ / std::sqrt(2.0 * snr) : 0.0;
  }

  double half_length() const { return half_length_; }
  double boundary(long index) const { return start_ + index * half_length_; }

  // Data bit of a symbol, drawn when first needed.
  int bit(long symbol) {
    while (static_cast<long>(bits_.size()) <= symbol + 2) {
      int value;
      if (mode_ == "idle") {
        value = 1;
      } else {
        value = static_cast<int>(rng_() & 1u);
      }
      bits_.push_back(value);
    }
    return bits_[symbol];
  }

  double level(long half) {
    long symbol = half >= 0 ? half / 2 : -((-half + 1) / 2);
    long part = half - 2 * symbol;
    if (mode_ == "carrier") return 1.0;
    double first = bit(symbol < 0 ? 0 : symbol) ? 1.0 : -1.0;
    return part == 0 ? first : -first;
  }

  long half_index(double time) const {
    return static_cast<long>(std::floor((time - start_) / half_length_));
  }

  void prompt(long n, int16_t* re, int16_t* im) {
    long j0 = half_index(n);
    long j1 = half_index(n + 1.0 - 1e-9);
    double value;
    if (j0 == j1) {
      value = level(j0);
    } else {
      double fraction = boundary(j1) - n;
      value = fraction * level(j0) + (1.0 - fraction) * level(j1);
    }
    if (jitter_rms_ > 0) {
      std::normal_distribution<double> step(0.0, jitter_rms_ * std::sqrt(1.0 - jitter_pole_ * jitter_pole_));
      jitter_ = jitter_pole_ * jitter_ + step(rng_);
    }
    double angle = 2.0 * M_PI * doppler_ * n / kSampleRate + phase_ + jitter_;
    std::normal_distribution<double> gauss(0.0, noise_sigma_);
    double x = amplitude_ * value * std::cos(angle) + gauss(rng_);
    double y = amplitude_ * value * std::sin(angle) + gauss(rng_);
    *re = saturate(x);
    *im = saturate(y);
  }

  void set_mode(const std::string& mode) { mode_ = mode; }
  // Later symbols follow the new mode, and symbols already drawn keep their data.
  void restart_data_from(long symbol) {
    if (static_cast<long>(bits_.size()) > symbol) bits_.resize(symbol);
  }
  // Moves every later boundary by a number of half-symbols (a half-symbol slip).
  void slip(double halves) { start_ += halves * half_length_; }
  void set_amplitude(double amplitude) { amplitude_ = amplitude; }
  // First-order low-pass phase noise, as left by a carrier loop of the given bandwidth
  void set_phase_jitter(double rms_radians, double bandwidth) {
    jitter_rms_ = rms_radians;
    jitter_pole_ = std::exp(-2.0 * M_PI * bandwidth / kSampleRate);
  }
  void set_carrier(double doppler, double phase) {
    doppler_ = doppler;
    phase_ = phase;
  }

 private:
  static int16_t saturate(double v) {
    long r = std::lround(v);
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return static_cast<int16_t>(r);
  }

  double amplitude_ = 2048.0;
  double half_length_;
  double start_;
  double noise_sigma_ = 0.0;
  double doppler_ = 0.0;
  double phase_ = 0.0;
  double jitter_ = 0.0, jitter_rms_ = 0.0, jitter_pole_ = 0.0;
  std::string mode_ = "random";
  std::vector<int> bits_;
  std::mt19937 rng_;
};

// TESTBENCH
class Bench {
 public:
  Bench(Stimulus* stimulus, const Config& config, uint64_t cycle_limit)
      : stimulus_(stimulus), cycle_limit_(cycle_limit) {
    dut_ = new Vapd_symsync;
    write_config(config);
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->carrier_symsync_prompt = 0;
    set_state(kIdle, false, false);
    for (int i = 0; i < 4; ++i) tick();
    dut_->rst_n = 1;
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  void write_config(const Config& c) {
    Packer<6> p(170);
    p.field(c.hsym_rate, 32);
    p.field(c.timing_kp_shift, 5);
    p.field(c.timing_ki_shift, 5);
    p.field(c.dttl_kp_shift, 5);
    p.field(c.dttl_ki_shift, 5);
    p.field(c.dttl_window, 2);
    p.field(c.arm_shift, 4);
    p.field(c.settle_len, 16);
    p.field(c.settle_thresh, 16);
    p.field(c.scan_len, 12);
    p.field(c.notrans_len, 16);
    p.field(c.lock_shift, 4);
    p.field(static_cast<uint16_t>(c.lock_thresh), 16);
    p.field(c.ambig_len, 12);
    p.field(c.ambig_margin, 8);
    p.field(c.amp_ref, 8);
    p.field(c.amp_shift, 4);
    if (p.position_ != 0) {
      std::printf("FAIL: config packing is %d bits off\n", p.position_);
      std::exit(1);
    }
    for (int i = 0; i < 6; ++i) dut_->hostif_symsync_cfg[i] = p.words_[i];
  }

  // The supervisor holds locks_held in the tracking states while every lock holds, and the tests
  // that remove the signal clear it themselves.
  void set_state(int state, bool entry, bool restart) {
    state_ = state;
    bool held = held_ && state >= kCodePullin && !entry;
    dut_->supervisor_symsync_ctrl =
        (state << 4) | (entry << 3) | (restart << 2) | (fast_ << 1) | (held ? 1 : 0);
  }

  void set_pass(bool fast, bool held) {
    fast_ = fast;
    held_ = held;
    set_state(state_, false, false);
  }

  // Enters a state with a one-cycle entry pulse.
  void enter(int state) {
    set_state(state, true, false);
    tick();
    set_state(state, false, false);
  }

  void dttl_restart() {
    set_state(state_, false, true);
    tick();
    set_state(state_, false, false);
  }

  void reset_pulse(int cycles) {
    dut_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) {
      tick();
      if (dut_->symsync_chain_hsym || (dut_->symsync_hostif_symbol & 0x40) ||
          dut_->symsync_supervisor_lock || dut_->symsync_supervisor_resolved ||
          dut_->symsync_supervisor_timing_settled || dut_->symsync_supervisor_no_transition)
        reset_leak_ = true;
    }
    dut_->rst_n = 1;
    pending_.clear();
    last_symbol_ = -1;
  }

  void tick() {
    dut_->eval();
    Verilated::threadContextp()->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    Verilated::threadContextp()->timeInc(1);
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
    if (cycle_ > cycle_limit_) {
      std::printf("FAIL: watchdog after %llu cycles\n",
                  static_cast<unsigned long long>(cycle_));
      std::exit(1);
    }
  }

  // One baseband slot with the prompt valid in cycle 0 and the outputs watched after it.
  void slot() {
    int16_t re, im;
    stimulus_->prompt(sample_, &re, &im);
    uint64_t word = (1ull << 32) | (static_cast<uint64_t>(static_cast<uint16_t>(re)) << 16) |
                    static_cast<uint16_t>(im);
    dut_->carrier_symsync_prompt = word;
    if (ideal_) ideal_sample(re);
    tick();
    dut_->carrier_symsync_prompt = 0;
    for (int c = 1; c < kSlotCycles; ++c) {
      observe(c);
      tick();
    }
    ++sample_;
  }

  void observe(int slot_cycle) {
    uint8_t hsym = dut_->symsync_chain_hsym;
    if (hsym & 2) {
      if (slot_cycle > 3) hsym_late_ = true;
      strobe(sample_, hsym & 1);
    }
    uint8_t symbol = dut_->symsync_hostif_symbol;
    if (symbol & 0x40) {
      int value = static_cast<int8_t>(static_cast<uint8_t>(symbol << 2)) >> 2;
      soft(value);
    }
  }

  // Sample n covers stimulus time [n, n + 1). The ideal strobe is the sample
  // that holds the boundary in its later half or the next sample's earlier
  // half, so the error from the end of the strobe sample is within half a
  // sample of the timing error and has the same mean.
  void strobe(long n, bool second) {
    double end = n + 1.0;
    long index = std::lround((end - stimulus_->boundary(0)) / stimulus_->half_length());
    double error = end - stimulus_->boundary(index);
    ++strobes_;
    last_error_ = error;
    recent_.push_back(std::fabs(error));
    if (recent_.size() > 64) recent_.pop_front();
    if (measure_) {
      error_sum_ += std::fabs(error);
      error_signed_sum_ += error;
      error_square_sum_ += error * error;
      error_max_ = std::max(error_max_, std::fabs(error));
      ++error_count_;
    }
    bool true_second = (index % 2 + 2) % 2 == 0;  // boundary at the end of a symbol
    if (check_second_) {
      ++second_checked_;
      if (second != true_second) ++second_wrong_;
    }
    if (second && state_ == kDataValid) {
      pending_.push_back(index / 2 - 1);
    }
  }

  void soft(int value) {
    ++symbols_;
    if (value < -31 || value > 31) ++symbol_range_errors_;
    if (pending_.empty()) {
      ++symbol_unexpected_;
      return;
    }
    long symbol = pending_.front();
    pending_.pop_front();
    if (last_symbol_ >= 0 && symbol != last_symbol_ + 1) ++symbol_gaps_;
    last_symbol_ = symbol;
    int expected = stimulus_->bit(symbol) ? 1 : -1;
    int sign = value > 0 ? 1 : (value < 0 ? -1 : 0);
    if (sign != expected) ++symbol_errors_;
    magnitude_sum_ += std::abs(value);

    // Hard decision from the sign bit, against the ideal receiver on the same samples
    if (ideal_) {
      bool hard_wrong = (value >= 0) != (expected > 0);
      double difference = half_sums_[2 * symbol] - half_sums_[2 * symbol + 1];
      bool ideal_wrong = (difference >= 0) != (expected > 0);
      ++paired_symbols_;
      hard_errors_ += hard_wrong;
      ideal_errors_ += ideal_wrong;
      only_design_wrong_ += hard_wrong && !ideal_wrong;
      only_ideal_wrong_ += ideal_wrong && !hard_wrong;
    }
  }

  // IDEAL RECEIVER
  // Matched filter on the true half-symbols. A sample that straddles a
  // boundary is shared by the fraction of it on each side.
  void ideal_sample(int16_t re) {
    long first = stimulus_->half_index(sample_);
    long last = stimulus_->half_index(sample_ + 1.0 - 1e-9);
    if (first == last) {
      half_sums_[first] += re;
    } else {
      double fraction = stimulus_->boundary(last) - sample_;
      half_sums_[first] += fraction * re;
      half_sums_[last] += (1.0 - fraction) * re;
    }
    while (!half_sums_.empty() && half_sums_.begin()->first < first - 64)
      half_sums_.erase(half_sums_.begin());
  }

  // Prints the status fields when +trace=1 is given.
  void trace(const char* label) {
    if (!g_trace) return;
    const uint32_t* w = dut_->symsync_hostif_status.data();
    unsigned __int128 full = (static_cast<unsigned __int128>(w[2]) << 64) |
                             (static_cast<unsigned __int128>(w[1]) << 32) | w[0];
    auto bits = [&](int low, int width) {
      return static_cast<uint64_t>((full >> low) & ((1ull << width) - 1));
    };
    std::printf("%s n=%ld gain=%llu lock=%d terr=%d even=%llu odd=%llu par=%llu settled=%d "
                "notr=%d lk=%d res=%d last_err=%.2f recent=%.2f\n",
                label, sample_, static_cast<unsigned long long>(bits(57, 16)),
                static_cast<int16_t>(bits(41, 16)), static_cast<int16_t>(bits(25, 16)),
                static_cast<unsigned long long>(bits(13, 12)),
                static_cast<unsigned long long>(bits(1, 12)),
                static_cast<unsigned long long>(bits(0, 1)), settled(), no_transition(), lock(),
                resolved(), last_error_, recent_error());
  }

  void run_halves(double halves) {
    long count = static_cast<long>(halves * stimulus_->half_length());
    for (long i = 0; i < count; ++i) slot();
  }

  // Mean |strobe error| over the last 64 strobes.
  double recent_error() const {
    double sum = 0;
    for (double e : recent_) sum += e;
    return recent_.empty() ? 0.0 : sum / recent_.size();
  }

  bool settled() const { return dut_->symsync_supervisor_timing_settled; }
  bool no_transition() const { return dut_->symsync_supervisor_no_transition; }
  bool lock() const { return dut_->symsync_supervisor_lock; }
  bool resolved() const { return dut_->symsync_supervisor_resolved; }
  long sample() const { return sample_; }

  void reset_measure() {
    error_sum_ = 0;
    error_signed_sum_ = 0;
    error_square_sum_ = 0;
    error_max_ = 0;
    error_count_ = 0;
  }

  Vapd_symsync* dut_;
  Stimulus* stimulus_;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_;
  long sample_ = 0;
  int state_ = kIdle;
  bool fast_ = false;
  bool held_ = true;
  long strobes_ = 0;
  bool hsym_late_ = false;
  bool measure_ = false;
  double error_sum_ = 0, error_max_ = 0, last_error_ = 0;
  double error_signed_sum_ = 0, error_square_sum_ = 0;
  bool ideal_ = false;
  std::map<long, double> half_sums_;
  long paired_symbols_ = 0, hard_errors_ = 0, ideal_errors_ = 0;
  long only_design_wrong_ = 0, only_ideal_wrong_ = 0;
  long error_count_ = 0;
  bool check_second_ = false;
  long second_checked_ = 0, second_wrong_ = 0;
  std::deque<long> pending_;
  std::deque<double> recent_;
  long symbols_ = 0, symbol_errors_ = 0, symbol_gaps_ = 0, symbol_unexpected_ = 0;
  long symbol_range_errors_ = 0, last_symbol_ = -1;
  double magnitude_sum_ = 0;
  bool reset_leak_ = false;
};

int g_failures = 0;

void check(bool ok, const char* what, double value) {
  std::printf("%s %-52s %g\n", ok ? "ok  " : "FAIL", what, value);
  if (!ok) ++g_failures;
}

// Sign errors allowed for n symbols: three times coherent BPSK at the symbol
// Es/N0 plus four standard deviations, and never fewer than four.
double allowed_errors(double cn0, double symbol_rate, long n) {
  double es_n0 = std::pow(10.0, cn0 / 10.0) / symbol_rate;
  double ideal = 0.5 * std::erfc(std::sqrt(es_n0));
  return std::max(4.0, 3.0 * ideal * n + 4.0 * std::sqrt(ideal * n));
}

uint32_t rate_word(double symbol_rate) {
  return static_cast<uint32_t>(std::llround(2.0 * symbol_rate / kSampleRate * 4294967296.0));
}

// Pull-in from a given offset, then DTTL, resolution and soft symbols.
void test_chain(double symbol_rate, double offset, double cn0, double doppler, uint32_t seed,
                const Config& config, double max_error) {
  Stimulus stimulus(symbol_rate, offset, cn0, seed);
  stimulus.set_carrier(doppler, 0.7);
  Bench bench(&stimulus, config, 400000000ull);
  bench.run_halves(20);

  // NONCOHERENT PULL-IN
  bench.enter(kCodePullin);
  long settle_sample = -1;
  double settle_error = 0;
  double settled_worst = 0;
  long limit = static_cast<long>(arg_double("pullin", 8000) * stimulus.half_length());
  // With +hold the pull-in phase ends that many half-symbols after settling
  long hold = static_cast<long>(arg_double("hold", 0) * stimulus.half_length());
  bool no_transition_seen = false;
  while (bench.sample() < limit && !(hold > 0 && settle_sample >= 0 && bench.sample() >= settle_sample + hold)) {
    bench.slot();
    no_transition_seen |= bench.no_transition();
    if (bench.settled() && settle_sample < 0) {
      settle_sample = bench.sample();
      settle_error = bench.recent_error();
    }
    if (bench.settled()) settled_worst = std::max(settled_worst, bench.recent_error());
    if (bench.sample() % 4800 == 0) bench.trace("pullin");
  }
  check(!no_transition_seen, "no_transition stays low with data", no_transition_seen);
  check(settle_sample >= 0, "timing_settled in CODE_PULLIN (half-symbols)",
        settle_sample / stimulus.half_length());
  // Settled must not be declared, or held, while the timing is far off.
  check(settle_sample >= 0 && settle_error < 2.0 * max_error,
        "mean |strobe error| when settled rises (samples)", settle_error);
  check(settled_worst < 3.0 * max_error, "worst mean |strobe error| while settled (samples)",
        settled_worst);
  bench.measure_ = true;
  bench.run_halves(400);
  bench.measure_ = false;
  double mean_error = bench.error_sum_ / std::max(1L, bench.error_count_);
  check(mean_error < max_error, "mean |strobe error| after pull-in (samples)", mean_error);

  // CARRIER LOCKED, DTTL
  stimulus.set_carrier(0.0, 0.0);
  bench.enter(kCarrierTrack);
  bench.run_halves(600);
  bench.trace("ctrack");
  bench.enter(kSymbolSync);
  long dttl_start = bench.sample();
  long dttl_limit = dttl_start + static_cast<long>(arg_double("dttl_wait", 3000) * stimulus.half_length());
  while (bench.sample() < dttl_limit && !(bench.lock() && bench.resolved())) {
    bench.slot();
    if (bench.sample() % 4800 == 0) bench.trace("dttl");
  }
  check(bench.lock(), "DTTL lock (half-symbols to lock and resolve)",
        (bench.sample() - dttl_start) / stimulus.half_length());
  check(bench.resolved(), "ambiguity resolved", bench.resolved());

  // DATA
  bench.enter(kDataValid);
  bench.check_second_ = true;
  bench.measure_ = true;
  bench.reset_measure();
  for (int part = 0; part < 20; ++part) {
    bench.run_halves(200);
    bench.trace("data");
  }
  mean_error = bench.error_sum_ / std::max(1L, bench.error_count_);
  check(mean_error < max_error, "mean |strobe error| in DATA_VALID (samples)", mean_error);
  check(bench.second_wrong_ == 0, "second marks the end of every symbol (wrong)",
        bench.second_wrong_);
  check(bench.resolved(), "still resolved", bench.resolved());
  check(bench.symbols_ > 1900, "soft symbols delivered", bench.symbols_);
  check(bench.symbol_gaps_ == 0 && bench.symbol_unexpected_ == 0,
        "one soft symbol per symbol (gaps + extras)",
        bench.symbol_gaps_ + bench.symbol_unexpected_);
  check(bench.symbol_range_errors_ == 0, "soft symbols within +-31", bench.symbol_range_errors_);
  double allowed = allowed_errors(cn0, symbol_rate, bench.symbols_);
  check(bench.symbol_errors_ <= allowed, "soft symbol sign errors against the data",
        bench.symbol_errors_);
  double mean_magnitude = bench.magnitude_sum_ / std::max(1L, bench.symbols_);
  check(std::fabs(mean_magnitude - config.amp_ref) < 0.25 * config.amp_ref + 1.0,
        "mean soft magnitude", mean_magnitude);
  check(!bench.hsym_late_, "hsym within 3 cycles of the prompt", bench.hsym_late_);
}

// Es/N0 in dB at which coherent BPSK has the given symbol error rate.
double bpsk_es_n0_db(double rate) {
  double low = -30.0, high = 20.0;
  for (int i = 0; i < 60; ++i) {
    double middle = 0.5 * (low + high);
    if (0.5 * std::erfc(std::sqrt(std::pow(10.0, middle / 10.0))) > rate) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return 0.5 * (low + high);
}

// Hard decisions in DATA_VALID with the carrier removed exactly, against
// coherent BPSK and against an ideal receiver on the same samples.
void test_ser(double offset, double cn0, uint32_t seed, const Config& config) {
  const double symbol_rate = 216e3;
  Stimulus stimulus(symbol_rate, offset, cn0, seed);
  stimulus.set_phase_jitter(arg_double("phase_jitter", 0.0) * M_PI / 180.0, 500.0);
  Bench bench(&stimulus, config, 320000000ull);
  bench.ideal_ = true;
  bench.run_halves(20);

  // PULL-IN AND DTTL
  bench.enter(kCodePullin);
  long limit = static_cast<long>(arg_double("pullin", 130000) * stimulus.half_length());
  while (!bench.settled() && bench.sample() < limit) bench.slot();
  check(bench.settled(), "timing_settled in CODE_PULLIN (half-symbols)",
        bench.sample() / stimulus.half_length());
  bench.enter(kCarrierTrack);
  bench.run_halves(600);
  bench.enter(kSymbolSync);
  long start = bench.sample();
  limit = start + static_cast<long>(arg_double("dttl_wait", 16000) * stimulus.half_length());
  while (bench.sample() < limit && !(bench.lock() && bench.resolved())) bench.slot();
  check(bench.lock() && bench.resolved(), "DTTL lock and resolution (half-symbols)",
        (bench.sample() - start) / stimulus.half_length());
  bench.enter(kDataValid);
  bench.run_halves(2.0 * arg_double("settle_symbols", 1000));

  // COUNT
  bench.check_second_ = true;
  bench.measure_ = true;
  bench.reset_measure();
  bench.paired_symbols_ = bench.hard_errors_ = bench.ideal_errors_ = 0;
  bench.only_design_wrong_ = bench.only_ideal_wrong_ = 0;
  long symbols = static_cast<long>(arg_double("symbols", 20000));
  while (bench.paired_symbols_ < symbols) bench.slot();

  // TIMING
  double count = std::max(1L, bench.error_count_);
  double mean = bench.error_signed_sum_ / count;
  double mean_square = bench.error_square_sum_ / count;
  double samples_per_symbol = 2.0 * stimulus.half_length();
  double timing_rms = std::sqrt(std::max(0.0, mean_square - 1.0 / 12.0));
  std::printf("     strobe error mean %.3f, rms %.3f samples\n", mean, std::sqrt(mean_square));
  std::printf("     timing error rms %.3f samples, %.2f %% of a symbol (sampling removed)\n",
              timing_rms, 100.0 * timing_rms / samples_per_symbol);
  check(timing_rms < arg_double("max_timing_rms", 0.01) * samples_per_symbol,
        "rms timing error in DATA_VALID (samples)", timing_rms);

  // SYMBOL ERRORS
  double n = static_cast<double>(bench.paired_symbols_);
  double es_n0 = cn0 - 10.0 * std::log10(symbol_rate);
  double theory = 0.5 * std::erfc(std::sqrt(std::pow(10.0, es_n0 / 10.0)));
  double rate = bench.hard_errors_ / n;
  double ideal_rate = bench.ideal_errors_ / n;
  std::printf("     design %ld errors (SER %.4f, loss %.2f dB), ideal receiver %ld (SER %.4f, "
              "loss %.2f dB), coherent BPSK SER %.4f\n",
              bench.hard_errors_, rate, es_n0 - bpsk_es_n0_db(rate), bench.ideal_errors_,
              ideal_rate, es_n0 - bpsk_es_n0_db(ideal_rate), theory);
  // The ideal receiver must agree with theory, or the stimulus is wrong
  double spread = std::sqrt(theory * (1.0 - theory) * n);
  check(std::fabs(bench.ideal_errors_ - theory * n) < 3.5 * spread,
        "ideal receiver errors against coherent BPSK", bench.ideal_errors_);
  // Paired against the ideal receiver, only discordant symbols add variance
  long difference = bench.only_design_wrong_ - bench.only_ideal_wrong_;
  double discordant = 1.96 * std::sqrt(static_cast<double>(bench.only_design_wrong_ +
                                                           bench.only_ideal_wrong_));
  double reference = bpsk_es_n0_db(ideal_rate);
  double loss = reference - bpsk_es_n0_db(rate);
  double loss_low = reference - bpsk_es_n0_db(ideal_rate + (difference - discordant) / n);
  double loss_high = reference - bpsk_es_n0_db(ideal_rate + (difference + discordant) / n);
  std::printf("     discordant symbols: %ld only the design wrong, %ld only the ideal wrong\n",
              bench.only_design_wrong_, bench.only_ideal_wrong_);
  std::printf("     loss against the ideal receiver %.3f dB (95 %% interval %.3f to %.3f)\n", loss,
              loss_low, loss_high);
  check(loss <= arg_double("max_loss", 0.1), "loss against the ideal receiver (dB)", loss);
  check(bench.second_wrong_ == 0, "second marks the end of every symbol (wrong)",
        bench.second_wrong_);
  check(bench.resolved(), "still resolved", bench.resolved());
  check(bench.symbol_gaps_ == 0 && bench.symbol_unexpected_ == 0,
        "one soft symbol per symbol (gaps + extras)",
        bench.symbol_gaps_ + bench.symbol_unexpected_);
}

// Idle fill must not resolve, random data then resolves, and idle fill keeps it.
void test_idle(const Config& config, double cn0, uint32_t seed) {
  Stimulus stimulus(216e3, 0.3, cn0, seed);
  stimulus.set_mode("idle");
  Bench bench(&stimulus, config, 400000000ull);
  bench.enter(kCodePullin);
  bench.run_halves(3000);
  bench.enter(kCarrierTrack);
  bench.run_halves(600);
  bench.enter(kSymbolSync);
  bool resolved_on_idle = false;
  bool locked_on_idle = false;
  long halves = 40 * config.ambig_len * 2;
  for (long i = 0; i < static_cast<long>(halves * stimulus.half_length()); ++i) {
    bench.slot();
    resolved_on_idle |= bench.resolved();
    locked_on_idle |= bench.lock();
  }
  check(locked_on_idle, "DTTL locks on idle fill", locked_on_idle);
  check(!resolved_on_idle, "no resolution on idle fill (blocks)", 40);

  stimulus.set_mode("random");
  stimulus.restart_data_from(stimulus.half_index(bench.sample()) / 2 + 2);
  long start = bench.sample();
  while (!bench.resolved() && bench.sample() < start + static_cast<long>(40 * 128 * stimulus.half_length()))
    bench.slot();
  check(bench.resolved(), "resolved on random data (half-symbols)",
        (bench.sample() - start) / stimulus.half_length());
  bench.check_second_ = true;
  bench.enter(kDataValid);
  bench.run_halves(1000);
  stimulus.set_mode("idle");
  stimulus.restart_data_from(stimulus.half_index(bench.sample()) / 2 + 2);
  bool dropped = false;
  for (long i = 0; i < static_cast<long>(20 * 128 * stimulus.half_length()); ++i) {
    bench.slot();
    dropped |= !bench.resolved();
  }
  check(!dropped, "resolution held through idle fill", dropped);
  check(bench.second_wrong_ == 0, "second correct through idle fill (wrong)", bench.second_wrong_);
  check(bench.symbol_errors_ <= allowed_errors(cn0, 216e3, bench.symbols_), "soft symbol sign errors",
        bench.symbol_errors_);
  check(bench.symbol_gaps_ == 0 && bench.symbol_unexpected_ == 0,
        "one soft symbol per symbol (gaps + extras)",
        bench.symbol_gaps_ + bench.symbol_unexpected_);
}

// Brings a bench from CODE_PULLIN to a resolved SYMBOL_SYNC, or returns false on a time-out.
bool acquire(Bench& bench, Stimulus& stimulus) {
  bench.enter(kCodePullin);
  bench.run_halves(arg_double("pullin", 3000));
  bench.enter(kCarrierTrack);
  bench.run_halves(600);
  bench.enter(kSymbolSync);
  long limit = bench.sample() + static_cast<long>(arg_double("dttl_wait", 3000) * stimulus.half_length());
  while (bench.sample() < limit && !(bench.lock() && bench.resolved())) bench.slot();
  return bench.lock() && bench.resolved();
}

// A half-symbol slip in DATA_VALID must drop the resolution, which then returns
// with the other parity. A DTTL restart must clear lock and resolution.
void test_slip(const Config& config, double cn0, uint32_t seed) {
  Stimulus stimulus(216e3, 0.6, cn0, seed);
  Bench bench(&stimulus, config, 400000000ull);
  check(acquire(bench, stimulus), "acquired before the slip", 1);
  bench.enter(kDataValid);
  bench.run_halves(400);
  double slip_window = std::max(8 * 128, 4 * config.ambig_len);
  stimulus.slip(1.0);
  long start = bench.sample();
  long limit = start + static_cast<long>(slip_window * stimulus.half_length());
  while (bench.resolved() && bench.sample() < limit) bench.slot();
  // The first two quarters counted wholly after the slip end within three quarters.
  double drop_halves = (bench.sample() - start) / stimulus.half_length();
  check(!bench.resolved() && drop_halves <= 1.5 * config.ambig_len + 4,
        "resolution dropped after a slip (half-symbols)", drop_halves);
  bench.enter(kSymbolSync);
  start = bench.sample();
  limit = start + static_cast<long>(slip_window * stimulus.half_length());
  while (!(bench.resolved() && bench.lock()) && bench.sample() < limit) bench.slot();
  check(bench.resolved(), "resolved again (half-symbols)",
        (bench.sample() - start) / stimulus.half_length());
  bench.check_second_ = true;
  bench.enter(kDataValid);
  bench.symbol_errors_ = 0;
  bench.symbols_ = 0;
  bench.run_halves(1000);
  check(bench.second_wrong_ == 0, "second correct after the slip (wrong)", bench.second_wrong_);
  check(bench.symbol_errors_ <= allowed_errors(cn0, 216e3, bench.symbols_),
        "soft symbol sign errors after the slip", bench.symbol_errors_);

  bench.enter(kSymbolSync);
  bench.dttl_restart();
  check(!bench.lock() && !bench.resolved(), "DTTL restart clears lock and resolution",
        bench.lock() + bench.resolved());
  start = bench.sample();
  limit = start + static_cast<long>(arg_double("dttl_wait", 3000) * stimulus.half_length());
  while (!(bench.resolved() && bench.lock()) && bench.sample() < limit) bench.slot();
  check(bench.lock() && bench.resolved(), "lock and resolution after restart (half-symbols)",
        (bench.sample() - start) / stimulus.half_length());
}

// Reset in DATA_VALID must silence every output, and the chain must lock again.
void test_reset(const Config& config, double cn0, uint32_t seed) {
  Stimulus stimulus(216e3, 0.15, cn0, seed);
  Bench bench(&stimulus, config, 400000000ull);
  check(acquire(bench, stimulus), "acquired before reset", 1);
  bench.enter(kDataValid);
  bench.run_halves(100);
  for (int i = 0; i < 5; ++i) bench.tick();
  bench.set_state(kIdle, false, false);
  bench.reset_pulse(40);
  check(!bench.reset_leak_, "outputs quiet during reset", bench.reset_leak_);
  bench.second_wrong_ = 0;
  bench.symbol_errors_ = 0;
  bench.symbols_ = 0;
  check(acquire(bench, stimulus), "acquired after reset", 1);
  bench.check_second_ = true;
  bench.enter(kDataValid);
  bench.run_halves(1000);
  check(bench.second_wrong_ == 0, "second correct after reset (wrong)", bench.second_wrong_);
  check(bench.symbol_errors_ <= allowed_errors(cn0, 216e3, bench.symbols_),
        "soft symbol sign errors after reset", bench.symbol_errors_);
  check(bench.symbol_gaps_ == 0 && bench.symbol_unexpected_ == 0,
        "one soft symbol per symbol after reset", bench.symbol_gaps_ + bench.symbol_unexpected_);
}

// Lock must keep following the lock metric after it is first reached. The
// signal is removed in DATA_VALID, so the metric decays towards zero with a
// time constant of 2^lock_shift boundaries, and lock must drop. It must return
// when the signal does.
void test_loss(const Config& config, double cn0, uint32_t seed) {
  Stimulus stimulus(216e3, 0.2, cn0, seed);
  Bench bench(&stimulus, config, 400000000ull);
  check(acquire(bench, stimulus), "acquired before the loss", 1);
  bench.enter(kDataValid);
  bench.run_halves(400);
  check(bench.lock(), "lock held before the loss", bench.lock());

  // SIGNAL OFF
  stimulus.set_amplitude(0.0);
  long start = bench.sample();
  double bound = 4.0 * (1 << config.lock_shift);
  long limit = start + static_cast<long>(2.0 * bound * stimulus.half_length());
  while (bench.lock() && bench.sample() < limit) bench.slot();
  double drop_halves = (bench.sample() - start) / stimulus.half_length();
  check(!bench.lock() && drop_halves <= bound, "lock dropped after the signal loss (half-symbols)",
        drop_halves);
  long quiet_samples = static_cast<long>(bound * stimulus.half_length());
  long low_count = 0;
  for (long i = 0; i < quiet_samples; ++i) {
    bench.slot();
    if (!bench.lock()) ++low_count;
    if (bench.sample() % 2400 == 0) bench.trace("quiet");
  }
  check(low_count >= 0.95 * quiet_samples, "lock stays low without signal (fraction of samples)",
        static_cast<double>(low_count) / quiet_samples);

  // SIGNAL BACK
  stimulus.set_amplitude(2048.0);
  start = bench.sample();
  limit = start + static_cast<long>(3000 * stimulus.half_length());
  while (!bench.lock() && bench.sample() < limit) bench.slot();
  check(bench.lock(), "lock returns with the signal (half-symbols)",
        (bench.sample() - start) / stimulus.half_length());
}

// Coast through a dropout and a fast pass. The stimulus runs off the programmed symbol rate by
// rate_offset (60 kHz of Doppler at 2 GHz gives 3e-5), so a coast at the programmed rate would
// drift by that fraction of every half-symbol, 11.6 samples over the short coast. After it the
// timing must still lie inside the middle window, and the fast CODE_PULLIN entry keeps the settle
// results. A coast of 2^15 half-symbols or more restarts the settle test.
void test_coast(const Config& config, double cn0, uint32_t seed) {
  const double rate_offset = arg_double("rate_offset", 3e-5);
  const double coast_halves = arg_double("coast", 8000);
  Stimulus stimulus(216e3 * (1.0 + rate_offset), 0.3, cn0, seed);
  Bench bench(&stimulus, config, 2000000000ull);
  check(acquire(bench, stimulus), "acquired before the dropout", 1);
  bench.enter(kDataValid);
  bench.run_halves(arg_double("track", 20000));
  const double window = 6.0;  // half the middle window at 216 ksym/s, in samples

  for (int round = 0; round < 2; ++round) {
    const double coast = round == 0 ? coast_halves : 33000;
    bench.enter(kDataValid);
    bench.run_halves(2000);
    check(bench.lock(), "lock before the dropout", bench.lock());

    // Signal gone, locks_held clear, the dropout declared 2000 half-symbols later
    stimulus.set_amplitude(0.0);
    bench.set_pass(false, false);
    bench.run_halves(2000);
    bench.set_pass(true, false);
    bench.enter(kPnVerify);
    bench.run_halves(coast - 2500);
    stimulus.set_amplitude(2048.0);
    bench.run_halves(500);

    // Drift over the coast, from the strobes of the last 64 half-symbols
    const double drift = bench.recent_error();
    const double expected_drift = rate_offset * stimulus.half_length() * coast;
    std::printf("coast of %.0f half-symbols: mean |strobe error| %.2f samples, %.2f at the "
                "programmed rate\n", coast, drift, expected_drift);
    bench.enter(kCodePullin);
    bench.tick();
    if (round == 0) {
      check(drift < window, "mean |strobe error| after a short coast (samples)", drift);
      check(bench.settled(), "timing_settled at once after a short coast", bench.settled());
    } else {
      check(!bench.settled(), "settle test restarts after a long coast", bench.settled());
    }
    bench.set_pass(true, true);
    bench.run_halves(3000);
    bench.set_pass(false, true);
    bench.enter(kCarrierTrack);
    bench.run_halves(600);
    bench.enter(kSymbolSync);
    long limit = bench.sample() + static_cast<long>(3000 * stimulus.half_length());
    while (bench.sample() < limit && !(bench.lock() && bench.resolved())) bench.slot();
    check(bench.lock() && bench.resolved(), "DTTL lock and resolution after the coast",
          bench.lock() && bench.resolved());
  }
}

// A carrier without data must raise no_transition in CODE_PULLIN.
void test_no_transition(const Config& config, double cn0, uint32_t seed) {
  Stimulus stimulus(216e3, 0.4, cn0, seed);
  stimulus.set_mode("carrier");
  stimulus.set_carrier(20e3, 0.0);
  Bench bench(&stimulus, config, 200000000ull);
  bench.enter(kCodePullin);
  long start = bench.sample();
  double bound = config.notrans_len + 2.0 * config.scan_len + 4;
  while (!bench.no_transition() &&
         bench.sample() < start + static_cast<long>(bound * stimulus.half_length()))
    bench.slot();
  check(bench.no_transition(), "no_transition on a carrier without data (half-symbols)",
        (bench.sample() - start) / stimulus.half_length());
  check(!bench.settled(), "timing_settled stays low", bench.settled());
  bench.enter(kCarrierSweep);
  bench.run_halves(200);
  check(bench.no_transition(), "no_transition held in CARRIER_SWEEP", bench.no_transition());
  bench.enter(kIdle);
  bench.run_halves(2);
  check(!bench.no_transition(), "no_transition cleared below CODE_PULLIN", bench.no_transition());
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.size() > 1 && a[0] == '+') {
      size_t eq = a.find('=');
      if (eq != std::string::npos) g_args[a.substr(1, eq - 1)] = a.substr(eq + 1);
    }
  }
  std::string test = arg_string("test", "chain");
  g_trace = arg_double("trace", 0) != 0;
  double symbol_rate = arg_double("rate", 216e3);
  double cn0 = arg_double("cn0", 60.0);
  uint32_t seed = static_cast<uint32_t>(arg_double("seed", 1));
  std::string preset = arg_string("preset", "design_point");
  if (preset != "design_point" && preset != "strong") {
    std::printf("FAIL: unknown preset %s\n", preset.c_str());
    return 1;
  }
  Config config = preset == "strong" ? strong_signal() : Config{};
  config.hsym_rate = rate_word(symbol_rate);
  config.timing_kp_shift = static_cast<int>(arg_double("timing_kp", config.timing_kp_shift));
  config.timing_ki_shift = static_cast<int>(arg_double("timing_ki", config.timing_ki_shift));
  config.dttl_kp_shift = static_cast<int>(arg_double("dttl_kp", config.dttl_kp_shift));
  config.dttl_ki_shift = static_cast<int>(arg_double("dttl_ki", config.dttl_ki_shift));
  config.arm_shift = static_cast<int>(arg_double("arm_shift", config.arm_shift));
  config.dttl_window = static_cast<int>(arg_double("dttl_window", config.dttl_window));
  config.lock_thresh = static_cast<int>(arg_double("lock_thresh", config.lock_thresh));
  config.scan_len = static_cast<int>(arg_double("scan_len", config.scan_len));
  config.settle_len = static_cast<int>(arg_double("settle_len", config.settle_len));
  config.settle_thresh = static_cast<int>(arg_double("settle_thresh", config.settle_thresh));
  config.lock_shift = static_cast<int>(arg_double("lock_shift", config.lock_shift));
  config.ambig_len = static_cast<int>(arg_double("ambig_len", config.ambig_len));
  config.ambig_margin = static_cast<int>(arg_double("ambig_margin", config.ambig_margin));
  config.amp_shift = static_cast<int>(arg_double("amp_shift", config.amp_shift));
  config.notrans_len = static_cast<int>(arg_double("notrans_len", config.notrans_len));
  std::printf("test %s rate %.0f cn0 %.1f seed %u settings %s\n", test.c_str(), symbol_rate, cn0,
              seed, preset.c_str());

  if (test == "chain") {
    test_chain(symbol_rate, arg_double("offset", 0.0), cn0, arg_double("doppler", 0.0), seed,
               config, arg_double("max_error", 0.03) * kSampleRate / symbol_rate / 2.0);
  } else if (test == "ser") {
    test_ser(arg_double("offset", 0.3), cn0, seed, config);
  } else if (test == "idle") {
    test_idle(config, cn0, seed);
  } else if (test == "slip") {
    test_slip(config, cn0, seed);
  } else if (test == "reset") {
    test_reset(config, cn0, seed);
  } else if (test == "loss") {
    test_loss(config, cn0, seed);
  } else if (test == "coast") {
    test_coast(config, cn0, seed);
  } else if (test == "notrans") {
    test_no_transition(config, cn0, seed);
  } else {
    std::printf("FAIL: unknown test %s\n", test.c_str());
    return 1;
  }
  if (g_failures) {
    std::printf("FAIL: %d checks failed\n", g_failures);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
