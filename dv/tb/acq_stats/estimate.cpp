#include "estimate.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "acq_float.h"
#include "rng.h"

using namespace apd;

namespace {

constexpr double kBasebandRate = 1e9 / 48.0;
constexpr double kPi = 3.14159265358979323846;

// Energy of a cell at a distance of x chips from the signal, rectangular chips
double straddle(double x) {
  const double amplitude = std::max(0.0, 1.0 - std::fabs(x));
  return amplitude * amplitude;
}

// Mean energy of the signal's partial correlations per sample, over the half-chip hypotheses of
// a random code. An even shift leaves runs of one chip and an odd shift runs of half a chip, the
// segment cuts the runs at its edges, and a data transition inside a run splits it into two
// halves of opposite sign.
double self_noise(double samples_per_chip, double seg_len, double transitions) {
  double sum = 0.0;
  for (double run : {samples_per_chip, 0.5 * samples_per_chip}) {
    const double cut = std::min(run, seg_len);
    const double runs = seg_len * run - cut * cut / 3.0;
    sum += runs - transitions * (2.0 / 3.0) * cut * cut;
  }
  return 0.5 * sum / seg_len;
}

}  // namespace

int run_estimate(const Plusargs &args, const CaseFile &cases) {
  std::vector<double> lengths;
  {
    std::stringstream stream(args.text("estimate"));
    std::string item;
    while (std::getline(stream, item, ',')) lengths.push_back(std::strtod(item.c_str(), nullptr));
  }
  const double cn0 = args.number("cn0_dbhz", cases.number("cn0_dbhz", 48.3));
  const double seg_len = args.number("seg_len", cases.number("seg_len", 48));
  const double chip_rate = args.number("chip_rate", cases.number("chip_rate", 3.08e6));
  const double doppler = cases.number("doppler", 0.0);
  const double code_doppler = args.number("code_doppler", cases.number("code_doppler", 0.0));
  const double symbol_rate = cases.number("symbol_rate", 216e3);
  const double extra_loss_db = args.number("extra_loss_db", 0.0);
  const double rate = args.number("false_alarm_rate", 0.01);
  const double distinct = std::min(4096.0, 2.0 * cases.number("period", 1023));
  const double floor_spread = args.number("floor_spread", 7e-4);

  // SEGMENT SIGNAL-TO-NOISE RATIO
  const double per_sample = std::pow(10.0, cn0 / 10.0) / kBasebandRate;
  const double phase = kPi * doppler / kBasebandRate;
  const double doppler_loss =
      doppler == 0.0 ? 1.0 : std::pow(std::sin(phase * seg_len) / (seg_len * std::sin(phase)), 2.0);
  const double half_symbol = kBasebandRate / (2.0 * symbol_rate);
  const double boundary = std::min(1.0, seg_len / half_symbol);
  const double transitions = 0.75 * boundary;
  const double data_loss = 1.0 - transitions * (2.0 / 3.0);
  const double data_second = 1.0 - transitions + transitions / 5.0;  // mean of the squared data loss
  const double data_spread = std::max(0.0, data_second / (data_loss * data_loss) - 1.0);
  const double extra_loss = std::pow(10.0, -extra_loss_db / 10.0);
  const double segment_snr = seg_len * per_sample * doppler_loss * data_loss * extra_loss;

  // FLOOR RISE FROM THE SIGNAL
  const double samples_per_chip = kBasebandRate / chip_rate;
  const double rise = per_sample * extra_loss * self_noise(samples_per_chip, seg_len, transitions);

  std::printf("estimate: C/N0 %.2f dB-Hz, M %.0f, segment SNR %.4f (%.2f dB) after %.2f dB Doppler, %.2f dB data "
              "and %.2f dB other loss, floor rise from the signal %.5f\n",
              cn0, seg_len, segment_snr, 10.0 * std::log10(segment_snr), -10.0 * std::log10(doppler_loss),
              -10.0 * std::log10(data_loss), extra_loss_db, rise);

  // Signal energy of the seven cells around the signal in each dwell of a noiseless model run
  // (+signal_only +dwell_report), over the noise mean of that run, in place of the triangle
  std::vector<std::vector<double>> measured;
  const std::string cells_from = args.text("cells_from", "");
  if (!cells_from.empty()) {
    std::ifstream log(cells_from);
    const double noise_rms = cases.number("noise_rms", 401.0);
    const double noise_mean = 2.0 * noise_rms * noise_rms * seg_len * args.number("cells_dwell_len", 15000.0);
    std::string line;
    while (std::getline(log, line)) {
      if (line.rfind("dwell decision", 0) != 0) continue;
      const size_t at = line.find(" cells ");
      if (at == std::string::npos) continue;
      std::stringstream values(line.substr(at + 7));
      std::vector<double> cells;
      double value;
      while (values >> value) cells.push_back(value / noise_mean);
      measured.push_back(cells);
    }
    std::printf("estimate: signal energies of %zu noiseless model dwells from %s\n", measured.size(),
                cells_from.c_str());
    if (measured.empty()) return 1;
  }

  Rng draws(args.integer("seed", 77), "estimate");
  const int trials = static_cast<int>(args.integer("estimate_trials", 40000));
  const double link = 2.0 - std::sqrt(3.0);  // link / (1 + link^2) = 0.25
  for (double dwell_len : lengths) {
    const double cell = 1.0 - std::pow(1.0 - rate, 1.0 / distinct);
    const double multiple = multiple_for_cell_crossing(static_cast<int>(dwell_len), cell);
    const double dwell_time = dwell_len * seg_len / kBasebandRate;
    const double drift = code_doppler * dwell_time;  // chips per dwell

    // Former estimate: the mean straddle loss of a quarter chip and a floor without the signal
    const double mean_straddle = (1.0 - std::pow(0.75, 3.0)) / 0.75;
    const double old_mean = 1.0 + segment_snr * mean_straddle;
    const double old_sd = std::sqrt((1.0 + 2.0 * segment_snr * mean_straddle) / dwell_len);
    const double old_detection = 0.5 * std::erfc(-(old_mean - multiple) / old_sd / std::sqrt(2.0));

    // Corrected estimate: the floor and every cell away from the peak carry the signal's partial
    // correlations, and the straddle of the cells around the peak is drawn for each dwell with its
    // drift. Neighbouring half-chip cells share half their chips, so their coherent sums correlate
    // by 0.5 and their energies by 0.25.
    int detections = 0;
    double peak_sum = 0.0;
    std::vector<double> signal;
    for (int trial = 0; trial < trials; ++trial) {
      signal.clear();
      if (!measured.empty()) {
        for (double value : measured[trial % measured.size()]) signal.push_back(value * extra_loss);
      } else {
        const double start = draws.uniform() * 0.5;  // signal position after cell 0, in chips
        for (int j = -1; j <= 2; ++j) {
          double energy = 0.0;
          constexpr int kSteps = 16;
          for (int step = 0; step < kSteps; ++step) {
            const double position = start + drift * ((step + 0.5) / kSteps - 0.5);
            energy += straddle(position - 0.5 * j) / kSteps;
          }
          signal.push_back(segment_snr * energy);
        }
      }
      const double threshold = multiple * (1.0 + rise) * (1.0 + floor_spread * draws.normal());
      double noise_shared = draws.normal();
      bool detect = draws.chance(rate);
      double best_mean = 0.0;
      for (double energy : signal) {
        const double mean = 1.0 + energy;
        const double spread = std::sqrt((1.0 + 2.0 * energy + data_spread * energy * energy) / dwell_len);
        const double noise_own = draws.normal();
        const double value = mean + spread * (noise_own + link * noise_shared) / std::sqrt(1.0 + link * link);
        noise_shared = noise_own;
        best_mean = std::max(best_mean, mean);
        if (value > threshold) detect = true;
      }
      peak_sum += best_mean / (1.0 + rise);
      if (detect) ++detections;
    }
    std::printf("estimate N %.0f (%.1f ms, drift %.3f chip): thresh_mult %lld (%.5f), former estimate %.3f "
                "(peak %.5f of the floor), corrected %.3f (mean peak %.5f of the floor)\n",
                dwell_len, 1e3 * dwell_time, drift, (long long)std::llround(multiple * 65536.0), multiple,
                old_detection, old_mean, double(detections) / trials, peak_sum / trials);
  }
  return 0;
}
