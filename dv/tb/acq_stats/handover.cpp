#include "handover.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "acq_float.h"
#include "acq_handover.h"
#include "pn_code.h"
#include "rng.h"

using namespace apd;

namespace {

constexpr double kBasebandRate = 1e9 / 48.0;
constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr int kFarCells = 32;

// Received signal and replica of one verify, sample by sample. The replica position h counts
// half-chips at the rate in use, and a slew is not run but accounted for in the frame.
class Scene {
 public:
  Scene(const std::vector<uint8_t> &code, double chip_rate, double code_offset, double symbol_rate,
        double doppler, double cn0_dbhz, double noise_rms, Rng &rng)
      : code_(code), rng_(rng), noise_rms_(noise_rms) {
    period_ = static_cast<int64_t>(code.size());
    chip_step_ = (chip_rate + code_offset) / kBasebandRate;
    replica_step_ = 2.0 * chip_rate / kBasebandRate;
    symbol_step_ = symbol_rate / kBasebandRate;
    carrier_step_ = kTwoPi * doppler / kBasebandRate;
    amplitude_ = std::sqrt(2.0 * noise_rms * noise_rms / kBasebandRate * std::pow(10.0, cn0_dbhz / 10.0));
    phase_ = rng_.uniform() * static_cast<double>(period_);
    replica_ = 2.0 * phase_ + 20.0 + rng_.uniform() * 2.0 * static_cast<double>(period_ - 20);
    symbol_ = rng_.uniform();
    const double carrier = rng_.uniform() * kTwoPi;
    rotor_re_ = std::cos(carrier);
    rotor_im_ = std::sin(carrier);
    turn_re_ = std::cos(carrier_step_);
    turn_im_ = std::sin(carrier_step_);
    bit_ = rng_.bit();
  }

  // Position of the signal in the frame: replica minus received, in half-chips, unwrapped
  double truth() const { return replica_ - 2.0 * phase_; }
  void set_level(double level) { level_ = level; }
  double replica() const { return replica_; }
  void set_rate(double offset) { rate_ = offset; }

  void next(double &re, double &im, int64_t &half_chip) {
    re = noise_rms_ * rng_.normal();
    im = noise_rms_ * rng_.normal();
    const int64_t chip = static_cast<int64_t>(std::floor(phase_)) % period_;
    double level = (symbol_ - std::floor(symbol_)) < 0.5 ? 1.0 : -1.0;
    if (bit_) level = -level;
    if (code_[static_cast<size_t>(chip)]) level = -level;
    re += level_ * amplitude_ * level * rotor_re_;
    im += level_ * amplitude_ * level * rotor_im_;
    half_chip = static_cast<int64_t>(std::floor(replica_));

    // ADVANCE
    phase_ += chip_step_;
    replica_ += replica_step_ + rate_;
    const double before = std::floor(symbol_);
    symbol_ += symbol_step_;
    if (std::floor(symbol_) != before) bit_ = rng_.bit();
    symbol_ -= before;
    const double rotor_re = rotor_re_ * turn_re_ - rotor_im_ * turn_im_;
    rotor_im_ = rotor_re_ * turn_im_ + rotor_im_ * turn_re_;
    rotor_re_ = rotor_re;
  }

  // Code value of hypothesis k for a sample at half-chip count h
  double chip(int64_t half_chip, int64_t hypothesis) const {
    const int64_t twice = 2 * period_;
    const int64_t index = (((half_chip - hypothesis) % twice) + twice) % twice / 2;
    return code_[static_cast<size_t>(index)] ? -1.0 : 1.0;
  }

 private:
  const std::vector<uint8_t> &code_;
  Rng &rng_;
  int64_t period_ = 1;
  double noise_rms_ = 0.0, amplitude_ = 0.0, level_ = 1.0;
  double chip_step_ = 0.0, replica_step_ = 0.0, symbol_step_ = 0.0, carrier_step_ = 0.0;
  double phase_ = 0.0, replica_ = 0.0, symbol_ = 0.0, rate_ = 0.0;
  double rotor_re_ = 1.0, rotor_im_ = 0.0, turn_re_ = 1.0, turn_im_ = 0.0;  // carrier phasor
  bool bit_ = false;
};

struct DwellCells {
  std::vector<int64_t> hypotheses;  // window first, then the far cells
  std::vector<double> cells;
  int window = 0;
  double truth_middle = 0.0;        // signal position at the middle sample
  double replica_first = 0.0, replica_end = 0.0;
};

// Runs one dwell from sample start and returns its cells. Samples between dwells are drawn too,
// so the noise and the signal stay continuous.
void run_dwell(Scene &scene, DwellCells &dwell, int seg_len, int dwell_len, int64_t &sample, int64_t start) {
  while (sample < start) {
    double re, im;
    int64_t half_chip;
    scene.next(re, im, half_chip);
    ++sample;
  }
  std::fill(dwell.cells.begin(), dwell.cells.end(), 0.0);
  dwell.replica_first = scene.replica();
  const int64_t middle = start + static_cast<int64_t>(dwell_len) * seg_len / 2;
  struct Group {
    int64_t half_chip;
    double re, im;
  };
  std::vector<Group> groups;
  for (int segment = 0; segment < dwell_len; ++segment) {
    groups.clear();
    for (int n = 0; n < seg_len; ++n) {
      double re, im;
      int64_t half_chip;
      if (sample == middle) dwell.truth_middle = scene.truth();
      scene.next(re, im, half_chip);
      ++sample;
      if (groups.empty() || groups.back().half_chip != half_chip) groups.push_back({half_chip, 0.0, 0.0});
      groups.back().re += re;
      groups.back().im += im;
    }
    for (size_t h = 0; h < dwell.hypotheses.size(); ++h) {
      double sum_re = 0.0, sum_im = 0.0;
      for (const Group &group : groups) {
        const double value = scene.chip(group.half_chip, dwell.hypotheses[h]);
        sum_re += value * group.re;
        sum_im += value * group.im;
      }
      dwell.cells[h] += sum_re * sum_re + sum_im * sum_im;
    }
  }
  dwell.replica_end = scene.replica();
}

void set_hypotheses(DwellCells &dwell, int64_t centre, int half, Rng &rng) {
  dwell.window = 2 * half + 1;
  dwell.hypotheses.clear();
  for (int k = -half - 1; k <= half + 1; ++k) dwell.hypotheses.push_back(centre + k);
  for (int far = 0; far < kFarCells; ++far) dwell.hypotheses.push_back(centre + 40 + static_cast<int64_t>(rng.below(1900)));
  dwell.cells.assign(dwell.hypotheses.size(), 0.0);
}

struct Peak {
  double value = 0.0;
  int64_t hypothesis = 0;
  bool inner = false;
  double fraction = 0.0;
};

// Maximum over the window (entries 1 to window of the list), ties to the lower hypothesis
Peak window_peak(const DwellCells &dwell) {
  Peak peak;
  int best = 1;
  for (int i = 1; i <= dwell.window; ++i) {
    if (dwell.cells[i] > dwell.cells[best]) best = i;
  }
  peak.value = dwell.cells[best];
  peak.hypothesis = dwell.hypotheses[best];
  peak.inner = best > 1 && best < dwell.window;
  peak.fraction = HandoverModel::fraction(dwell.cells[best - 1], dwell.cells[best], dwell.cells[best + 1]);
  return peak;
}

double far_mean(const DwellCells &dwell) {
  double sum = 0.0;
  for (size_t i = dwell.window + 2; i < dwell.cells.size(); ++i) sum += dwell.cells[i];
  return sum / kFarCells;
}

double percentile(std::vector<double> values, double quantile) {
  if (values.empty()) return 0.0;
  std::sort(values.begin(), values.end());
  const size_t index = std::min(values.size() - 1, static_cast<size_t>(std::ceil(quantile * values.size()) - 1));
  return values[index];
}

}  // namespace

int run_handover(const Plusargs &args, const CaseFile &cases) {
  HandoverFigures figures;
  if (!handover_model(args, cases, figures)) return 1;
  std::printf("%s\n", figures.passed > 0 ? "PASS" : "FAIL");
  return figures.passed > 0 ? 0 : 1;
}

bool handover_model(const Plusargs &args, const CaseFile &cases, HandoverFigures &figures) {
  CodeSpec spec;
  std::string error;
  if (!spec.load(cases, error)) {
    std::printf("FAIL: %s\n", error.c_str());
    return false;
  }
  const std::vector<uint8_t> code = make_code(spec);

  HandoverConfig config;
  config.seg_len = static_cast<int>(args.integer("seg_len", cases.unsigned_value("seg_len", 48)));
  config.dwell_len = static_cast<int>(args.integer("dwell_len", cases.unsigned_value("dwell_len", 15000)));
  config.verify_a = static_cast<int>(args.integer("verify_a", cases.unsigned_value("verify_a", 2)));
  config.verify_b = static_cast<int>(args.integer("verify_b", cases.unsigned_value("verify_b", 3)));
  config.code_half_chips = code.size() <= 2048 ? 2 * static_cast<int64_t>(code.size()) : 0;
  const double chip_rate = args.number("chip_rate", cases.number("chip_rate", 3.08e6));
  const double cn0 = args.number("cn0_dbhz", cases.number("cn0_dbhz", 48.3));
  const double multiple = args.integer("thresh_mult", cases.unsigned_value("thresh_mult", 67929)) / 65536.0;
  const double bin_step = static_cast<double>(cases.unsigned_value("bin_step", 378302369));
  const double bin_chips = bin_step / 281474976710656.0 * kBasebandRate / 2.0;  // chip/s per bin
  const double start_bins = args.number("start_bins", cases.number("start_bins", 0.0));
  const int trials = static_cast<int>(args.integer("trials", cases.unsigned_value("model_trials", 100)));
  const int gap = static_cast<int>(args.integer("gap_segments", 2));
  const double start_sign = cases.number("start_sign", 0.0);   // 0 draws the sign
  const double bin_spread = cases.number("bin_spread", 1.0);   // width of the drawn part of the start error
  const int faded_dwell = static_cast<int>(cases.unsigned_value("fade_verify_dwell", 0));  // signal off in it
  const bool verbose = args.has("verbose");
  const double noise_rms = cases.number("noise_rms", 401.0);
  const double dwell_samples = static_cast<double>(config.dwell_len) * config.seg_len;
  Rng rng(static_cast<uint64_t>(args.integer("seed", 1)), "handover");

  std::printf("handover model: C/N0 %.1f dB-Hz, %.2f Mchip/s, M %d N %d, verify %d of %d, bin %.2f chip/s, "
              "start error %.1f bins, %d trials\n",
              cn0, chip_rate / 1e6, config.seg_len, config.dwell_len, config.verify_a, config.verify_b, bin_chips,
              start_bins, trials);

  std::vector<double> &rate_errors = figures.rate_errors, &phase_errors = figures.phase_errors;
  int detected = 0, passed = 0, failed = 0, retunes = 0;
  for (int trial = 0; trial < trials; ++trial) {
    // Code Doppler left by the detecting bin, start_bins bins plus up to half a bin either side
    const double sign = start_sign != 0 ? start_sign : (rng.bit() ? 1.0 : -1.0);
    const double offset = sign * (start_bins + bin_spread * (rng.uniform() - 0.5)) * bin_chips;
    Scene scene(code, chip_rate, offset, cases.number("symbol_rate", 216e3), cases.number("doppler", 0.0), cn0,
                noise_rms, rng);
    HandoverModel model(config);
    DwellCells dwell;
    int64_t sample = 0;
    double rate_in_use = 0.0;  // half-chips per sample over the detecting bin

    // DETECTION DWELL
    const double truth_middle = scene.truth() + 0.5 * dwell_samples * (2.0 * chip_rate / kBasebandRate -
                                                                       2.0 * (chip_rate + offset) / kBasebandRate);
    set_hypotheses(dwell, static_cast<int64_t>(std::floor(truth_middle + 0.5)), 24, rng);
    run_dwell(scene, dwell, config.seg_len, config.dwell_len, sample, 0);
    double floor = far_mean(dwell);
    Peak peak = window_peak(dwell);
    if (peak.value <= multiple * floor) continue;
    ++detected;
    model.detect(peak.inner, static_cast<double>(peak.hypothesis) + peak.fraction, 0.5 * dwell_samples);

    // VERIFY
    int64_t start = static_cast<int64_t>(dwell_samples) + gap * config.seg_len;
    int64_t last_start = 0;
    int verify_dwell = 0;
    double steps = 0.0;  // half-chip steps counted in the last verify dwell
    while (!model.passed() && !model.failed()) {
      const double middle = static_cast<double>(start) + 0.5 * dwell_samples;
      set_hypotheses(dwell, model.centre(middle), config.window_half, rng);
      const double threshold = multiple * floor;
      ++verify_dwell;
      scene.set_level(verify_dwell == faded_dwell ? 0.0 : 1.0);
      run_dwell(scene, dwell, config.seg_len, config.dwell_len, sample, start);
      last_start = start;
      steps = std::floor(dwell.replica_end) - std::floor(dwell.replica_first);
      peak = window_peak(dwell);
      const bool crossed = peak.value > threshold;
      floor += (far_mean(dwell) - floor) / 8.0;
      const bool retune =
          model.verify(crossed, peak.inner, static_cast<double>(peak.hypothesis) + peak.fraction, middle);
      if (verbose)
        std::printf("trial %d dwell at %lld: centre window %lld, peak %lld%+.3f, %s, truth %.3f\n", trial,
                    (long long)start, (long long)dwell.hypotheses[1] + config.window_half,
                    (long long)peak.hypothesis, peak.fraction, crossed ? "crossed" : "no crossing",
                    dwell.truth_middle);
      if (retune) {
        // The decision comes M + 4 samples after the last one, and the new rate applies from there
        const int64_t decision = sample + config.seg_len + 4;
        run_dwell(scene, dwell, config.seg_len, 0, sample, decision);
        model.retune(static_cast<double>(decision));
        rate_in_use += model.retune_rate();
        scene.set_rate(rate_in_use);
        ++retunes;
      }
      start += static_cast<int64_t>(dwell_samples) + gap * config.seg_len;
    }
    if (model.failed()) {
      ++failed;
      continue;
    }
    ++passed;

    // CLOSED RATE AND SLEW
    const double closed = rate_in_use + model.residual_rate();
    const double truth_rate = 2.0 * offset / kBasebandRate;
    const double rate_error = (closed - truth_rate) * kBasebandRate / 2.0;
    const int64_t request = last_start + static_cast<int64_t>(dwell_samples) + config.seg_len + 4;
    run_dwell(scene, dwell, config.seg_len, 0, sample, request);
    const int64_t delay = model.slew(static_cast<double>(request), steps);
    const double end = model.slew_end(static_cast<double>(request), steps);

    // The replica is held for the delay, so the truth at the end moves with the frame drift
    const double truth_end = scene.truth() + (end - static_cast<double>(request)) * (rate_in_use - truth_rate);
    const double period = 2.0 * static_cast<double>(code.size());
    double phase_error = std::fmod(truth_end - static_cast<double>(delay), period);
    if (phase_error < -0.5 * period) phase_error += period;
    if (phase_error >= 0.5 * period) phase_error -= period;
    rate_errors.push_back(rate_error);
    phase_errors.push_back(0.5 * phase_error);
    if (verbose)
      std::printf("trial %d: offset %.3f chip/s, closed %.3f chip/s, error %.3f chip/s, slew %lld, start phase %.3f chip\n",
                  trial, offset, closed * kBasebandRate / 2.0, rate_error, (long long)delay, 0.5 * phase_error);
  }

  // FIGURES
  figures.passed = passed;
  summarize_errors(rate_errors, figures.rate_mean, figures.rate_spread, figures.rate_bound);
  summarize_errors(phase_errors, figures.phase_mean, figures.phase_spread, figures.phase_bound);
  std::printf("handover figures: C/N0 %.1f, %.2f Mchip/s, start %.1f bins: %d trials, %d detected, %d passed, "
              "%d failed, %d retunes; rate error mean %+.3f sd %.3f 99%% |e| %.3f chip/s; start phase mean %+.4f "
              "sd %.4f 99%% |e| %.4f chip\n",
              cn0, chip_rate / 1e6, start_bins, trials, detected, passed, failed, retunes, figures.rate_mean,
              figures.rate_spread, figures.rate_bound, figures.phase_mean, figures.phase_spread, figures.phase_bound);
  return true;
}

void summarize_errors(const std::vector<double> &values, double &mean, double &spread, double &bound) {
  mean = spread = bound = 0.0;
  if (values.empty()) return;
  for (double value : values) mean += value;
  mean /= values.size();
  for (double value : values) spread += (value - mean) * (value - mean);
  spread = values.size() > 1 ? std::sqrt(spread / (values.size() - 1)) : 0.0;
  std::vector<double> magnitudes;
  for (double value : values) magnitudes.push_back(std::fabs(value));
  bound = percentile(magnitudes, 0.99);
}
