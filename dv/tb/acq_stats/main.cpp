#include <verilated.h>

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <ctime>
#include <fstream>
#include <memory>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "Vapd_tb_acq.h"
#include "acq_float.h"
#include "estimate.h"
#include "handover.h"
#include "holdin.h"
#include "options.h"
#include "pn_code.h"
#include "rng.h"

using namespace apd;

namespace {

constexpr int kIdle = 0;
constexpr int kAgcSettle = 1;
constexpr int kPnSearch = 2;
constexpr double kBasebandRate = 1e9 / 48.0;
constexpr double kTwoPi = 6.283185307179586476925286766559;

[[noreturn]] void finish(bool pass, const std::string &reason) {
  if (!reason.empty()) std::printf("%s%s\n", pass ? "" : "FAIL: ", reason.c_str());
  std::printf("%s\n", pass ? "PASS" : "FAIL");
  std::fflush(stdout);
  std::exit(pass ? 0 : 1);
}

// Wilson score interval at 95%
void wilson(uint64_t hits, uint64_t trials, double &low, double &high) {
  const double z = 1.959963984540054;
  if (trials == 0) {
    low = 0.0;
    high = 1.0;
    return;
  }
  const double n = static_cast<double>(trials);
  const double p = hits / n;
  const double centre = (p + z * z / (2 * n)) / (1 + z * z / n);
  const double half = z * std::sqrt(p * (1 - p) / n + z * z / (4 * n * n)) / (1 + z * z / n);
  low = centre - half;
  high = centre + half;
}

// One-sided 95% upper bound of a binomial rate (Clopper-Pearson), by bisection on the tail
double upper_bound(uint64_t hits, uint64_t trials) {
  if (trials == 0 || hits >= trials) return 1.0;
  auto tail = [&](double rate) {
    double term = std::pow(1.0 - rate, static_cast<double>(trials));
    double sum = term;
    for (uint64_t k = 1; k <= hits; ++k) {
      term *= (static_cast<double>(trials - k + 1) / k) * (rate / (1.0 - rate));
      sum += term;
    }
    return sum;
  };
  double low = static_cast<double>(hits) / trials, high = 1.0;
  for (int step = 0; step < 60; ++step) {
    const double middle = 0.5 * (low + high);
    if (tail(middle) > 0.05) low = middle; else high = middle;
  }
  return high;
}

std::vector<double> number_list(const std::string &text) {
  std::vector<double> values;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) values.push_back(std::strtod(item.c_str(), nullptr));
  return values;
}

// Complex baseband in the front-end output format, with white noise of noise_rms per rail and
// optionally the Bi-phase-L, PN-spread carrier at the set C/N0
class BasebandSource {
 public:
  BasebandSource(const CaseFile &cases, std::vector<uint8_t> code, uint64_t seed, bool silent, bool noiseless)
      : code_(std::move(code)), noise_(seed, "noise"), data_(seed, "data") {
    signal_ = cases.has("cn0_dbhz");
    silent_ = silent;
    noiseless_ = noiseless;
    const double cn0 = cases.number("cn0_dbhz", 0.0);
    doppler_ = cases.number("doppler", 0.0);
    code_rate_ = cases.number("chip_rate", 3.08e6) + cases.number("code_doppler", 0.0);
    symbol_rate_ = cases.number("symbol_rate", 216e3);
    code_phase_ = cases.number("code_offset", 0.0);
    symbol_phase_ = cases.number("symbol_offset", 0.0);
    carrier_phase_ = cases.number("carrier_phase", 0.0);
    cn0_linear_ = std::pow(10.0, cn0 / 10.0);
    bit_ = data_.bit();
  }

  void set_noise(double rms) {
    noise_rms_ = rms;
    // Complex noise of 2 rms^2 over the baseband rate gives N0, and the carrier power is C = A^2
    const double density = 2.0 * rms * rms / kBasebandRate;
    amplitude_ = (signal_ && !silent_) ? std::sqrt(density * cn0_linear_) : 0.0;
  }

  void next(int &re, int &im) {
    const double noise_scale = noiseless_ ? 0.0 : noise_rms_;
    double value_re = noise_scale * noise_.normal();
    double value_im = noise_scale * noise_.normal();
    if (signal_) {
      const size_t chip = static_cast<size_t>(std::floor(code_phase_)) % code_.size();
      const double half = symbol_phase_ - std::floor(symbol_phase_);
      double level = half < 0.5 ? 1.0 : -1.0;
      if (bit_) level = -level;
      if (code_[chip]) level = -level;
      value_re += amplitude_ * level * std::cos(carrier_phase_);
      value_im += amplitude_ * level * std::sin(carrier_phase_);
    }
    re = clip(value_re);
    im = clip(value_im);

    // ADVANCE
    code_phase_ = std::fmod(code_phase_ + code_rate_ / kBasebandRate, static_cast<double>(code_.size()));
    const double before = std::floor(symbol_phase_);
    symbol_phase_ += symbol_rate_ / kBasebandRate;
    if (std::floor(symbol_phase_) != before) bit_ = data_.bit();
    symbol_phase_ -= before;
    carrier_phase_ = std::fmod(carrier_phase_ + kTwoPi * doppler_ / kBasebandRate, kTwoPi);
  }

  double amplitude() const { return amplitude_; }
  double code_phase() const { return code_phase_; }  // chips

 private:
  static int clip(double value) {
    const long rounded = std::lround(value);
    return static_cast<int>(std::min(2047L, std::max(-2048L, rounded)));
  }

  std::vector<uint8_t> code_;
  Rng noise_, data_;
  bool signal_ = false;
  bool silent_ = false;     // noise of the signal case with the signal left out
  bool noiseless_ = false;  // the signal alone, scaled for the set noise level
  bool bit_ = false;
  double cn0_linear_ = 0.0;
  double noise_rms_ = 0.0, amplitude_ = 0.0;
  double doppler_ = 0.0, code_rate_ = 0.0, symbol_rate_ = 0.0;
  double code_phase_ = 0.0, symbol_phase_ = 0.0, carrier_phase_ = 0.0;
};

// Prompt replica of the code generator with the code held. A 48-bit half-chip NCO steps the
// half-chip register, which restarts at h = 2 in IDLE. Slews and rate offsets are not modelled.
class ReplicaSource {
 public:
  ReplicaSource(std::vector<uint8_t> code, double chip_rate) : code_(std::move(code)) {
    increment_ = static_cast<uint64_t>(std::llround(2.0 * chip_rate / kBasebandRate * 281474976710656.0));
    half_chips_ = 2 * static_cast<uint32_t>(code_.size());
  }

  void restart() {
    h_ = 2;
    accumulator_ = 0;
    carry_ = false;
  }

  // One sample outside IDLE. The step flag is the carry taken into this sample.
  void advance(bool &prompt, bool &step, uint32_t &phase) {
    step = carry_;
    if (carry_) h_ = (h_ + 1) % half_chips_;
    const uint64_t sum = accumulator_ + increment_;
    carry_ = (sum >> 48) & 1;
    accumulator_ = sum & ((uint64_t(1) << 48) - 1);
    prompt = code_[h_ / 2] != 0;
    phase = h_;
  }

  void idle_word(bool &prompt, bool &step, uint32_t &phase) const {
    prompt = code_[1] != 0;
    step = false;
    phase = 2;
  }

  uint64_t increment() const { return increment_; }
  double half_chip() const { return h_ + std::ldexp(static_cast<double>(accumulator_), -48); }

 private:
  std::vector<uint8_t> code_;
  uint64_t increment_ = 0;
  uint32_t half_chips_ = 2;
  uint32_t h_ = 2;
  uint64_t accumulator_ = 0;
  bool carry_ = false;
};

struct Decision {
  bool training = false;
  bool detect = false;
  double peak_over_floor = 0.0;
  double threshold = 0.0;
  int peak_index = 0;
};

struct Tally {
  uint64_t dwells = 0, detections = 0;
  void add(const Decision &decision) {
    if (decision.training) return;
    ++dwells;
    if (decision.detect) ++detections;
  }
};

// Pooled figure of the share tests, read from their logs in the run's log folder. A share log
// counts only if it was started within the window before this test and has finished.
void summarize(const Plusargs &args, const CaseFile &cases, const std::string &binary) {
  std::string folder = binary.substr(0, binary.find_last_of('/'));
  const std::string bench = folder.substr(folder.find_last_of('/') + 1);
  folder = folder.substr(0, folder.find_last_of('/'));
  const std::vector<std::string> shares = [&] {
    std::vector<std::string> names;
    std::stringstream stream(args.text("summary"));
    std::string name;
    while (std::getline(stream, name, ',')) names.push_back(name);
    return names;
  }();
  const double window = args.number("summary_window", 3600.0);
  const double limit = args.number("summary_wait", 3600.0);
  const time_t started = std::time(nullptr);

  // The shares are launched before this test, so a short pause lets each one truncate its old log
  std::this_thread::sleep_for(std::chrono::seconds(2));

  uint64_t dwells = 0, detections = 0, shares_failed = 0, paired = 0, agreed = 0;
  for (const std::string &name : shares) {
    const std::string path = folder + "/logs/" + bench + "." + name + ".log";
    bool finished = false;
    while (!finished) {
      std::ifstream log(path);
      std::string line, last;
      long long share_start = 0;
      unsigned long long share_detections = 0, share_dwells = 0, share_paired = 0, share_agree = 0;
      bool counted = false;
      while (std::getline(log, line)) {
        if (line.empty()) continue;
        last = line;
        std::sscanf(line.c_str(), "started at %lld", &share_start);
        if (std::sscanf(line.c_str(), "RTL: %llu detections in %llu dwells", &share_detections, &share_dwells) == 2)
          counted = true;
        std::sscanf(line.c_str(), "same noise: %llu paired dwells, %llu agree", &share_paired, &share_agree);
      }
      const bool fresh = share_start > 0 && share_start + window >= started;
      if (fresh && (last == "PASS" || last == "FAIL")) {
        if (!counted) finish(false, "share " + name + " finished without a detection count");
        std::printf("share %s: %llu detections in %llu dwells, %s\n", name.c_str(), share_detections, share_dwells,
                    last.c_str());
        dwells += share_dwells;
        detections += share_detections;
        paired += share_paired;
        agreed += share_agree;
        if (last == "FAIL") ++shares_failed;
        finished = true;
      } else if (std::difftime(std::time(nullptr), started) > limit) {
        finish(false, "no finished share log from this run at " + path);
      } else {
        std::this_thread::sleep_for(std::chrono::seconds(5));
      }
    }
  }

  double low = 0.0, high = 0.0;
  wilson(detections, dwells, low, high);
  const double rate = dwells ? double(detections) / dwells : 0.0;
  if (shares_failed) finish(false, std::to_string(shares_failed) + " share tests failed");
  if (dwells == 0) finish(false, "no dwells");
  if (cases.has("false_alarm_rate")) {
    const double target = cases.number("false_alarm_rate", 0.0);
    std::printf("pooled false alarms: %llu in %llu dwells, %.4f (95%% interval %.4f to %.4f), programmed %.4f, "
                "limits %.4f to %.4f\n",
                (unsigned long long)detections, (unsigned long long)dwells, rate, low, high, target, 0.8 * target,
                1.2 * target);
    const bool inside = low >= 0.8 * target && high <= 1.2 * target;
    finish(inside, inside ? "" : "pooled false-alarm interval is not inside +-20% of the programmed rate");
  }
  const double expected = cases.number("model_detection", 0.0);
  const std::string criterion = args.text("criterion", cases.text("criterion", "full"));
  std::printf("pooled RTL detection: %llu in %llu dwells, %.4f (95%% interval %.4f to %.4f), model %.4f\n",
              (unsigned long long)detections, (unsigned long long)dwells, rate, low, high, expected);

  // The RTL and model detection probabilities differ by at most the rate at which their decisions on
  // the same noise differ, so a bound on that rate bounds the difference without a long run.
  if (criterion == "paired") {
    if (paired != dwells) finish(false, "a share has dwells without a paired model decision");
    const uint64_t differ = paired - agreed;
    const double bound = upper_bound(differ, paired);
    std::printf("same noise: %llu paired dwells, %llu differ, RTL minus model detection probability within "
                "+-%.4f (one-sided 95%% bound on the rate of differing decisions), limit 0.05\n",
                (unsigned long long)paired, (unsigned long long)differ, bound);
    finish(bound <= 0.05, bound <= 0.05 ? "" : "differing decisions do not bound the difference to 5 points");
  }
  const bool inside = low >= expected - 0.05 && high <= expected + 0.05;
  finish(inside, inside ? "" : "pooled interval is not inside the model +-5 points");
}

// One line per model dwell for the cell statistics of doc/acq.rst: the floor, the cell mean, the
// largest cell, and the cells at the signal's code offset (k = replica minus received half-chips,
// taken at the dwell end) with the mean of the cells away from it.
void report_dwell(const AcqFloatDwell &dwell, const std::vector<double> &cells, double code_phase, double half_chip,
                  int span) {
  double offset = std::fmod(half_chip - 2.0 * code_phase, static_cast<double>(span));
  if (offset < 0.0) offset += span;
  const int nearest = static_cast<int>(std::lround(offset)) % span;
  double best = 0.0, away = 0.0;
  int best_index = nearest, away_count = 0;
  for (int k = 0; k < AcqFloat::kHypotheses; ++k) {
    const int apart = std::abs(((k - nearest) % span + span + span / 2) % span - span / 2);
    if (apart <= 1 && cells[k] > best) {
      best = cells[k];
      best_index = k;
    }
    if (apart > 4) {
      away += cells[k];
      ++away_count;
    }
  }
  std::printf("dwell %s floor %.6e mean %.6e peak %d %.6e offset %.3f signal %d %.6e away %.6e cells",
              dwell.training ? "training" : "decision", dwell.floor_before, dwell.mean, dwell.peak_index, dwell.peak,
              offset, best_index, best, away_count ? away / away_count : 0.0);
  for (int k = nearest - 3; k <= nearest + 3; ++k) std::printf(" %.6e", cells[(k + span) % span]);
  std::printf("\n");
}

}  // namespace

int main(int argc, char **argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  Plusargs args(argc, argv);
  const std::string case_path = args.text("case");
  CaseFile cases(case_path);
  if (case_path.empty() || !cases.ok()) finish(false, "cannot read case file '" + case_path + "'");

  if (args.has("summary")) summarize(args, cases, argv[0]);
  std::printf("started at %lld\n", static_cast<long long>(std::time(nullptr)));
  if (cases.has("holdin_dwells")) return run_holdin(args, cases, argc, argv);
  if (cases.has("handover_trials") && !args.has("handover_model")) return run_handover_rtl(args, cases, argc, argv);

  CodeSpec spec;
  std::string error;
  if (!spec.load(cases, error)) finish(false, error);
  const std::vector<uint8_t> code = make_code(spec);

  if (args.has("handover_model")) return run_handover(args, cases);
  if (args.has("estimate")) {
    run_estimate(args, cases);
    finish(true, "");
  }

  // ANALYTIC TABLE
  // Cells taken as independent chi-square variables with 2N degrees of freedom over an exact floor,
  // with 2P distinct cells for a code of P chips up to 2048 chips
  const std::vector<double> analytic_dwells = number_list(args.text("analytic", ""));
  if (!analytic_dwells.empty()) {
    const std::vector<double> rates = number_list(args.text("table", "0.3,0.1,0.03,0.01"));
    const double distinct = std::min<double>(AcqFloat::kHypotheses, 2.0 * code.size());
    for (double dwells : analytic_dwells) {
      for (double rate : rates) {
        const double cell = 1.0 - std::pow(1.0 - rate, 1.0 / distinct);
        const double multiple = multiple_for_cell_crossing(static_cast<int>(dwells), cell);
        std::printf("analytic N %.0f cells %.0f rate %.4f multiple %.5f thresh_mult %lld\n", dwells, distinct, rate,
                    multiple, (long long)std::llround(multiple * 65536.0));
      }
    }
    finish(true, "");
  }

  // SETTINGS
  const bool model_only = args.has("model_only");
  const bool verbose = args.has("verbose");
  const uint64_t seed = static_cast<uint64_t>(args.integer("seed", static_cast<int64_t>(cases.unsigned_value("seed", 1))));
  const uint32_t seg_len = static_cast<uint32_t>(args.integer("seg_len", cases.unsigned_value("seg_len", 48)));
  const uint32_t dwell_len = static_cast<uint32_t>(args.integer("dwell_len", cases.unsigned_value("dwell_len", 8)));
  const uint32_t thresh_mult = static_cast<uint32_t>(args.integer("thresh_mult", cases.unsigned_value("thresh_mult", 65536)));
  const uint32_t floor_shift = static_cast<uint32_t>(cases.unsigned_value("floor_shift", 3));
  const uint32_t input_shift = static_cast<uint32_t>(cases.unsigned_value("input_shift", 7));
  const uint32_t energy_shift = static_cast<uint32_t>(cases.unsigned_value("energy_shift", 0));
  const uint64_t enables = static_cast<uint64_t>(args.integer("enables", cases.unsigned_value("enables", 1)));
  const uint64_t dwells_per_enable =
      static_cast<uint64_t>(args.integer("dwells_per_enable", cases.unsigned_value("dwells_per_enable", 16)));
  const std::vector<double> noise_levels = number_list(cases.text("noise_rms", "401"));
  const double chip_rate = cases.number("chip_rate", 3.08e6);

  AcqFloatConfig model_config;
  model_config.seg_len = static_cast<int>(seg_len);
  model_config.dwell_len = static_cast<int>(dwell_len);
  model_config.thresh_mult = thresh_mult / 65536.0;
  model_config.floor_shift = static_cast<int>(floor_shift);
  model_config.external_decisions = !model_only;
  AcqFloat model(model_config);

  BasebandSource baseband(cases, code, seed, args.has("no_signal"), args.has("signal_only"));
  const bool dwell_report = args.has("dwell_report");
  ReplicaSource replica(code, chip_rate);
  Rng slots(seed, "slot");
  const uint64_t slot = slots.below(16);

  // Watchdog from the line fill, the training dwell and the decisions of every enable
  const double line_fill_cycles = 4096.0 / (2.0 * chip_rate / kBasebandRate) * 16.0;
  const double dwell_cycles = (dwell_len + 3.0) * seg_len * 16.0;
  const uint64_t watchdog = static_cast<uint64_t>(
      1.5 * enables * (line_fill_cycles + 2e4 + (dwells_per_enable + 2.0) * dwell_cycles)) + 1000000;

  std::printf("case %s seed %llu %s: M %u N %u thresh_mult %u (%.5f) floor_shift %u input_shift %u, %llu enables of "
              "%llu dwells, watchdog %llu cycles\n",
              case_path.c_str(), (unsigned long long)seed, model_only ? "model only" : "RTL and model", seg_len,
              dwell_len, thresh_mult, thresh_mult / 65536.0, floor_shift, input_shift, (unsigned long long)enables,
              (unsigned long long)dwells_per_enable, (unsigned long long)watchdog);

  // DUT
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  std::unique_ptr<Vapd_tb_acq> dut;
  if (!model_only) {
    dut.reset(new Vapd_tb_acq(context.get()));
    dut->clk = 0;
    dut->rst_n = 0;
    dut->cfg_seg_len = seg_len;
    dut->cfg_dwell_len = dwell_len;
    dut->cfg_energy_shift = energy_shift;
    dut->cfg_input_shift = input_shift;
    dut->cfg_thresh_mult = thresh_mult;
    dut->cfg_floor_shift = floor_shift;
    dut->cfg_verify_a = 2;
    dut->cfg_verify_b = 3;
    dut->cfg_holdin_misses = 4;
    dut->cfg_bin_step = 0;
    dut->cfg_bin_count = 1;
    dut->cfg_code_blocks = 1;
    dut->cfg_holdin_shift = 10;
    dut->cfg_holdin_mult = 320;
    dut->ctrl_state = kIdle;
    dut->ctrl_entry = 0;
    dut->ctrl_fast_reacq = 0;
    dut->reacq_window = 0;
    dut->slew_busy = 0;
    dut->prompt_valid = 0;
    dut->rep_valid = 0;
    for (int n = 0; n < 8; ++n) {
      dut->eval();
      dut->clk = 1;
      dut->eval();
      dut->clk = 0;
      dut->eval();
    }
    dut->rst_n = 1;
  }

  // SUPERVISOR STAND-IN
  int state = kIdle;
  uint64_t state_until = 64;  // end of the current IDLE or AGC_SETTLE stay
  uint64_t enable = 0;
  bool entry = false;

  // RESULTS
  std::vector<Decision> rtl_enable, model_enable;
  Tally rtl_tally, model_tally;
  uint64_t paired = 0, agree = 0, rtl_only = 0, model_only_hits = 0;
  uint64_t floor_checks = 0, floor_jumps = 0, peaks_compared = 0, peaks_apart = 0;
  const bool with_signal = cases.has("cn0_dbhz");
  const int span = static_cast<int>(std::min<size_t>(AcqFloat::kHypotheses, 2 * code.size()));
  double worst_floor_step = 0.0;
  uint64_t training_detections = 0, status_mismatches = 0, slew_requests = 0, stray_pulses = 0;
  uint64_t last_dwell_count = 0, detect_pulses = 0, pulses_recorded = 0;
  int64_t status_read_at = -1;
  std::vector<double> ratios;  // peak over floor of every model decision, for the threshold table
  std::vector<AcqFloatDwell> model_pending;

  const auto started = std::chrono::steady_clock::now();
  const uint64_t stride = model_only ? 16 : 1;
  uint64_t cycle = model_only ? slot : 0;
  bool done = false;

  // The RTL threshold over the model threshold on the same noise stays within a few percent during an
  // enable (requantization clips more in loud dwells). A floor carried over from the previous enable,
  // whose noise level differs by 3 dB, would move it by a factor of two.
  auto close_enable = [&]() {
    const size_t count = std::min(rtl_enable.size(), model_enable.size());
    if (!model_only) {
      double first_scale = 0.0, last_scale = 0.0;
      for (size_t i = 0; i < count; ++i) {
        if (rtl_enable[i].training || model_enable[i].training) continue;
        if (model_enable[i].threshold > 0.0) {
          last_scale = rtl_enable[i].threshold / model_enable[i].threshold;
          if (first_scale == 0.0) first_scale = last_scale;
        }
        ++paired;

        // With a signal, both must find it. Aliased cells k and k + 2P are equal, and neighbours can swap
        // under requantization. Noise peaks are not compared, since close pairs of them swap too.
        if (with_signal && rtl_enable[i].detect && model_enable[i].detect) {
          const int apart = ((rtl_enable[i].peak_index - model_enable[i].peak_index) % span + span) % span;
          ++peaks_compared;
          if (std::min(apart, span - apart) > 2) ++peaks_apart;
        }
        if (rtl_enable[i].detect == model_enable[i].detect) {
          ++agree;
        } else if (rtl_enable[i].detect) {
          ++rtl_only;
        } else {
          ++model_only_hits;
        }
      }
      if (first_scale > 0.0 && last_scale > 0.0) {
        const double step = std::fabs(first_scale / last_scale - 1.0);
        worst_floor_step = std::max(worst_floor_step, step);
        ++floor_checks;
        if (step > 0.25) ++floor_jumps;
      }
    }
    rtl_enable.clear();
    model_enable.clear();
  };

  auto decisions_in_enable = [&]() {
    const std::vector<Decision> &list = model_only ? model_enable : rtl_enable;
    uint64_t count = 0;
    for (const Decision &decision : list) count += decision.training ? 0 : 1;
    return count;
  };

  auto hop_after_detection = [&]() {
    state = kAgcSettle;
    state_until = cycle + 4 * stride;
    entry = true;
  };

  while (!done) {
    if (cycle > watchdog) finish(false, "cycle watchdog expired");

    // SUPERVISOR
    if (state != kPnSearch && cycle >= state_until) {
      if (state == kIdle) {
        baseband.set_noise(noise_levels[enable % noise_levels.size()]);
        state = kAgcSettle;
        state_until = cycle + 32 * stride;
      } else {
        state = kPnSearch;
        model.enter_search(cycle);
      }
      entry = true;
    }
    if (state == kIdle) model.idle();
    if (state == kAgcSettle) model.leave_search();

    // BASEBAND AND REPLICA
    const bool valid = (cycle % 16) == slot;
    int re = 0, im = 0;
    bool prompt = false, step = false;
    uint32_t phase = 2;
    if (valid) {
      baseband.next(re, im);
      if (state == kIdle) {
        replica.restart();
        replica.idle_word(prompt, step, phase);
      } else {
        replica.advance(prompt, step, phase);
      }
      model.sample(re, im, prompt, step, cycle);
    }

    if (!model_only) {
      dut->ctrl_state = state;
      dut->ctrl_entry = entry;
      dut->rep_valid = valid;
      dut->rep_re = static_cast<uint16_t>(re) & 0xfff;
      dut->rep_im = static_cast<uint16_t>(im) & 0xfff;
      dut->rep_prompt = prompt;
      dut->rep_early = 0;
      dut->rep_late = 0;
      dut->rep_shaped = 0;
      dut->rep_step = step;
      dut->rep_slewing = 0;
      dut->rep_epoch = 0;
      dut->rep_phase = phase;
      dut->eval();
      dut->clk = 1;
      dut->eval();
      context->timeInc(1);
      dut->clk = 0;
      dut->eval();
      context->timeInc(1);
      if (context->gotFinish()) finish(false, "simulation stopped (assertion or $finish)");
    }
    entry = false;

    // MODEL DECISIONS
    for (const AcqFloatDwell &dwell : model.take_dwells()) {
      model_pending.push_back(dwell);
      Decision decision;
      decision.training = dwell.training;
      decision.detect = dwell.detect;
      decision.peak_over_floor = dwell.peak_over_floor;
      decision.threshold = dwell.threshold;
      decision.peak_index = dwell.peak_index;
      model_enable.push_back(decision);
      model_tally.add(decision);
      if (!dwell.training) ratios.push_back(dwell.peak_over_floor);
      if (dwell_report) report_dwell(dwell, model.cells(), baseband.code_phase(), replica.half_chip(), span);
      if (verbose)
        std::printf("model dwell%s: peak %d at %.4f of the floor, mean %.1f, %s\n", dwell.training ? " (training)" : "",
                    dwell.peak_index, dwell.peak_over_floor, dwell.mean, dwell.detect ? "detect" : "no detection");
    }
    if (model_only && !model_pending.empty() && cycle >= model_pending.front().decision_cycle) {
      const bool detect = model_pending.front().detect;
      model_pending.erase(model_pending.begin());
      if (decisions_in_enable() >= dwells_per_enable) {
        close_enable();
        done = ++enable == enables;
        state = kIdle;
        state_until = cycle + 64 * stride;
      } else if (detect && state == kPnSearch) {
        hop_after_detection();
        model.leave_search();
      }
    }
    if (!model_only) model_pending.clear();

    // RTL DECISIONS
    if (!model_only) {
      if (dut->slew_valid) ++slew_requests;
      if (dut->detect) ++detect_pulses;
      if (dut->verified || dut->verify_fail || dut->pn_lock) ++stray_pulses;
      const uint64_t dwell_count = dut->status_dwell_count;
      if (dwell_count != last_dwell_count) {
        last_dwell_count = dwell_count;
        model.decided(cycle);
        status_read_at = static_cast<int64_t>(cycle) + 8;
      }
      if (static_cast<int64_t>(cycle) == status_read_at) {
        status_read_at = -1;
        Decision decision;
        decision.training = rtl_enable.empty();
        decision.detect = detect_pulses > pulses_recorded;
        pulses_recorded = detect_pulses;
        const double floor = dut->status_noise_floor;
        decision.peak_over_floor = floor > 0 ? dut->status_peak_energy / floor : 0.0;
        decision.threshold = dut->status_threshold;
        decision.peak_index = static_cast<int>(dut->status_peak_index);
        if (decision.training && decision.detect) ++training_detections;
        const bool above = dut->status_peak_energy > dut->status_threshold;
        if (!decision.training && above != decision.detect) ++status_mismatches;
        rtl_enable.push_back(decision);
        rtl_tally.add(decision);
        if (verbose)
          std::printf("RTL dwell%s: peak %u energy %u threshold %u floor %u, %s\n", decision.training ? " (training)" : "",
                      dut->status_peak_index, dut->status_peak_energy, dut->status_threshold, dut->status_noise_floor,
                      decision.detect ? "detect" : "no detection");
        if (decisions_in_enable() >= dwells_per_enable) {
          close_enable();
          done = ++enable == enables;
          state = kIdle;
          state_until = cycle + 64;
        } else if (decision.detect) {
          hop_after_detection();
          model.leave_search();
        }
      }
    }
    cycle += stride;
  }

  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("ran %llu cycles in %.1f s (%.0f cycles/s)\n", (unsigned long long)cycle, seconds, cycle / seconds);

  // MODEL FIGURES
  double low = 0.0, high = 0.0;
  wilson(model_tally.detections, model_tally.dwells, low, high);
  const double model_rate = model_tally.dwells ? double(model_tally.detections) / model_tally.dwells : 0.0;
  std::printf("model: %llu detections in %llu dwells, %.4f (95%% interval %.4f to %.4f)\n",
              (unsigned long long)model_tally.detections, (unsigned long long)model_tally.dwells, model_rate, low,
              high);

  // Threshold multiples for the listed rates, from the peak-over-floor ratio of every model dwell
  const std::vector<double> rates = number_list(args.text("table", ""));
  if (!rates.empty()) {
    std::vector<double> sorted = ratios;
    std::sort(sorted.begin(), sorted.end());
    for (double rate : rates) {
      if (sorted.empty()) finish(false, "no model dwell for the threshold table");
      const size_t index = static_cast<size_t>(std::floor((1.0 - rate) * sorted.size()));
      const double multiple = sorted[std::min(index, sorted.size() - 1)];
      const uint64_t above = sorted.size() - std::min(index + 1, sorted.size());
      wilson(above, sorted.size(), low, high);
      std::printf("table N %u M %u rate %.4f multiple %.5f thresh_mult %lld dwells %zu (rate interval %.4f to %.4f)\n",
                  dwell_len, seg_len, rate, multiple, (long long)std::llround(multiple * 65536.0), sorted.size(), low,
                  high);
    }
  }
  if (model_only) finish(model_tally.dwells > 0, model_tally.dwells ? "" : "no model dwell completed");

  // RTL FIGURES
  const double rtl_rate = rtl_tally.dwells ? double(rtl_tally.detections) / rtl_tally.dwells : 0.0;
  wilson(rtl_tally.detections, rtl_tally.dwells, low, high);
  std::printf("RTL: %llu detections in %llu dwells, %.4f (95%% interval %.4f to %.4f)\n",
              (unsigned long long)rtl_tally.detections, (unsigned long long)rtl_tally.dwells, rtl_rate, low, high);
  std::printf("same noise: %llu paired dwells, %llu agree, %llu RTL only, %llu model only\n",
              (unsigned long long)paired, (unsigned long long)agree, (unsigned long long)rtl_only,
              (unsigned long long)model_only_hits);

  std::printf("threshold scale, RTL over model, from the first to the last dwell of an enable: worst change %.4f "
              "in %llu enables\n",
              worst_floor_step, (unsigned long long)floor_checks);

  std::printf("peaks of dwells that both detected: %llu compared, %llu more than two half-chips apart\n",
              (unsigned long long)peaks_compared, (unsigned long long)peaks_apart);

  bool pass = true;
  std::string reason;
  auto require = [&](bool ok, const std::string &what) {
    if (!ok && pass) reason = what;
    pass = pass && ok;
  };
  require(rtl_tally.dwells == enables * dwells_per_enable, "RTL completed fewer dwells than planned");
  require(training_detections == 0, "a training dwell detected");
  require(status_mismatches == 0, "a detection disagrees with the peak and threshold in the status");
  require(slew_requests == 0 && stray_pulses == 0, "slew request, verify event or PN lock during search");
  require(detect_pulses == pulses_recorded, "a detect pulse came with no dwell decision");
  require(peaks_apart == 0, "the RTL and the model found different peaks in a dwell that both detected");
  require(floor_checks == enables && floor_jumps == 0,
          "the first threshold after an enable is off the scale of the rest of that enable by more than 25%");

  // TARGETS
  if (cases.has("false_alarm_rate") && !args.has("share")) {
    const double target = cases.number("false_alarm_rate", 0.0);
    std::printf("false alarms: programmed %.4f, measured %.4f, interval %.4f to %.4f, limits %.4f to %.4f\n", target,
                rtl_rate, low, high, 0.8 * target, 1.2 * target);
    require(low >= 0.8 * target && high <= 1.2 * target,
            "false-alarm interval is not inside +-20% of the programmed rate");
  }
  if (cases.has("model_detection")) {
    const double expected = cases.number("model_detection", 0.0);
    const double tolerance = 0.05;
    const bool share = args.text("criterion", cases.text("criterion", "full")) == "paired";
    std::printf("detection: model %.4f (many trials), RTL %.4f, interval %.4f to %.4f\n", expected, rtl_rate, low,
                high);
    if (share) {
      // Differing decisions are judged over all shares by the pooled test
      require(paired == rtl_tally.dwells, "a dwell has no paired model decision");
    } else {
      require(low >= expected - tolerance && high <= expected + tolerance,
              "detection interval is not inside the model +-5 points");
    }
  }
  finish(pass, reason);
}
