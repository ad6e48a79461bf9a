#include "holdin.h"

#include <verilated.h>

#include <algorithm>
#include <chrono>
#include <cmath>
#include <complex>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vapd_tb_acq.h"
#include "codegen_model.h"
#include "rng.h"

namespace apd {

namespace {

constexpr double kAdcRate = 1e9 / 3.0;
constexpr int kDecimation = 16;
constexpr double kBasebandRate = kAdcRate / kDecimation;
constexpr int kIdle = 0;
constexpr int kAgcSettle = 1;
constexpr int kPnSearch = 2;
constexpr int kCodePullin = 4;
constexpr int kSlot = 5;  // replica valid in this cycle of every 16
constexpr double kChipScale = 64.0;  // an unfiltered shaped chip
constexpr double kTwoPi = 6.283185307179586476925286766559;

[[noreturn]] void finish(bool pass, const std::string &reason) {
  if (!reason.empty()) std::printf("%s%s\n", pass ? "" : "FAIL: ", reason.c_str());
  std::printf("%s\n", pass ? "PASS" : "FAIL");
  std::fflush(stdout);
  std::exit(pass ? 0 : 1);
}

// Normal quantile by bisection on the complementary error function
double normal_quantile(double probability) {
  double low = -12.0, high = 12.0;
  for (int step = 0; step < 100; ++step) {
    const double middle = 0.5 * (low + high);
    if (0.5 * std::erfc(-middle / std::sqrt(2.0)) < probability) low = middle; else high = middle;
  }
  return 0.5 * (low + high);
}

double normal_tail(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

// Chi-square quantile with k degrees of freedom (Wilson-Hilferty)
double chi_square_quantile(double probability, double k) {
  const double z = normal_quantile(probability);
  const double term = 1.0 - 2.0 / (9.0 * k) + z * std::sqrt(2.0 / (9.0 * k));
  return k * term * term * term;
}

// FRONT-END CHAIN
// CIC and both halfbands as one 181-tap FIR at the ADC rate, scaled to unit gain at DC
std::vector<double> chain_taps() {
  const double cic[13] = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
  const double halfband[15] = {-15, 0, 84, 0, -296, 0, 1251, 2048, 1251, 0, -296, 0, 84, 0, -15};
  auto stretch = [](const double *taps, int count, int factor) {
    std::vector<double> out((count - 1) * factor + 1, 0.0);
    for (int i = 0; i < count; ++i) out[i * factor] = taps[i];
    return out;
  };
  auto convolve = [](const std::vector<double> &x, const std::vector<double> &y) {
    std::vector<double> out(x.size() + y.size() - 1, 0.0);
    for (size_t i = 0; i < x.size(); ++i)
      for (size_t j = 0; j < y.size(); ++j) out[i + j] += x[i] * y[j];
    return out;
  };
  std::vector<double> taps =
      convolve(convolve(std::vector<double>(cic, cic + 13), stretch(halfband, 15, 4)), stretch(halfband, 15, 8));
  double total = 0.0;
  for (double tap : taps) total += tap;
  for (double &tap : taps) tap /= total;
  return taps;
}

// Engine requantization: round half up, arithmetic shift, clamp to +-7
int requantize(int64_t value, int shift) {
  const int64_t rounding = shift > 0 ? (int64_t(1) << (shift - 1)) : 0;
  return static_cast<int>(std::clamp<int64_t>((value + rounding) >> shift, -7, 7));
}

double requantize_real(double value, int shift) {
  return std::clamp(std::floor(value / std::ldexp(1.0, shift) + 0.5), -7.0, 7.0);
}

// Baseband of the front end at 20.833 MS/s. White complex noise and the Bi-phase-L, PN-spread carrier
// are formed at the ADC rate, filtered by the chain and decimated by 16. The mixer and the digital gain
// are taken as exact, so noise_rms per rail is what the AGC holds. Baseband sample m is centred on ADC
// sample 16 m - 75, where the replica code position is P(m) = origin + rate (m - m0), and the signal
// runs error_chips ahead of it.
class ChainSource {
 public:
  ChainSource(const std::vector<uint8_t> &code, const CaseFile &cases, uint64_t seed)
      : code_(code), taps_(chain_taps()), noise_(seed, "holdin noise"), data_(seed, "holdin data") {
    double energy = 0.0;
    for (double tap : taps_) energy += tap * tap;
    noise_adc_ = cases.number("noise_rms", 401.0) / std::sqrt(energy);
    signal_ = cases.has("cn0_dbhz");
    const double density = 2.0 * noise_adc_ * noise_adc_ / kAdcRate;
    amplitude_ = signal_ ? std::sqrt(density * std::pow(10.0, cases.number("cn0_dbhz", 0.0) / 10.0)) : 0.0;
    error_chips_ = cases.number("code_error", 0.0);
    symbol_step_ = cases.number("symbol_rate", 216e3) / kAdcRate;
    symbol_phase_ = cases.number("symbol_offset", 0.37);
    carrier_ = std::polar(1.0, cases.number("carrier_phase", 1.1));
    bit_ = data_.bit();
    history_.assign(kHistory, {0.0, 0.0});
    replica_history_.assign(kHistory, 0.0);
  }

  void align(double origin, int64_t sample, double rate) {
    origin_ = origin;
    origin_sample_ = sample;
    rate_ = rate;
    aligned_ = true;
  }

  bool aligned() const { return aligned_; }
  double replica_position(double sample) const { return origin_ + rate_ * (sample - origin_sample_); }
  int chip_sign(double position) const {
    const int64_t period = static_cast<int64_t>(code_.size());
    int64_t index = static_cast<int64_t>(std::floor(position)) % period;
    if (index < 0) index += period;
    return code_[index] ? -1 : 1;
  }

  // Next baseband sample, rounded and clipped to 12 bits. With the replica filter on, the band-limited
  // replica at that sample (unit chip amplitude) comes too.
  void next(int &re, int &im, double *filtered_replica = nullptr) {
    for (int k = 0; k < kDecimation; ++k) {
      const int64_t adc = kDecimation * sample_ + k;
      std::complex<double> value(noise_adc_ * noise_.normal(), noise_adc_ * noise_.normal());
      const double at = static_cast<double>(adc + 75) / kDecimation;
      if (aligned_ && signal_) {
        const double symbol = symbol_phase_ + symbol_step_ * static_cast<double>(adc);
        if (std::floor(symbol) != std::floor(last_symbol_)) bit_ = data_.bit();
        last_symbol_ = symbol;
        const double half = symbol - std::floor(symbol);
        const double level = (half < 0.5 ? 1.0 : -1.0) * (bit_ ? -1.0 : 1.0);
        value += amplitude_ * level * chip_sign(replica_position(at) + error_chips_) * carrier_;
      }
      history_[adc % kHistory] = value;
      if (filtered_replica) replica_history_[adc % kHistory] = chip_sign(replica_position(at));
    }
    const int64_t newest = kDecimation * sample_ + kDecimation - 1;
    std::complex<double> sum(0.0, 0.0);
    double replica = 0.0;
    for (size_t k = 0; k < taps_.size(); ++k) {
      const int64_t index = newest - static_cast<int64_t>(k);
      if (index < 0) break;
      sum += taps_[k] * history_[index % kHistory];
      if (filtered_replica) replica += taps_[k] * replica_history_[index % kHistory];
    }
    re = static_cast<int>(std::clamp<long>(std::lround(sum.real()), -2048, 2047));
    im = static_cast<int>(std::clamp<long>(std::lround(sum.imag()), -2048, 2047));
    if (filtered_replica) *filtered_replica = replica;
    ++sample_;
  }

  int64_t samples() const { return sample_; }
  double amplitude() const { return amplitude_; }

 private:
  static constexpr int64_t kHistory = 256;
  std::vector<uint8_t> code_;
  std::vector<double> taps_;
  Rng noise_, data_;
  std::vector<std::complex<double>> history_;
  std::vector<double> replica_history_;
  double noise_adc_ = 0.0, amplitude_ = 0.0, error_chips_ = 0.0;
  bool signal_ = false, bit_ = false, aligned_ = false;
  double symbol_step_ = 0.0, symbol_phase_ = 0.0, last_symbol_ = 0.0;
  std::complex<double> carrier_{1.0, 0.0};
  double origin_ = 0.0, rate_ = 0.0;
  int64_t origin_sample_ = 0, sample_ = 0;
};

// Double-precision hold-in and floor of the engine as doc/acq.rst states them, with the exact
// band-limited replica in place of the shaped table. The floor of a segment is the mean over the
// hypotheses of C_I^2 + C_Q^2, which for a code line of whole periods is the sum over sample pairs
// weighted by the autocorrelation of the half-chip sequence at their step distance.
class HoldinModel {
 public:
  HoldinModel(const std::vector<uint8_t> &code, int seg_len, int dwell_len, int input_shift, int holdin_shift)
      : seg_len_(seg_len), dwell_len_(dwell_len), piece_len_(seg_len <= 48 ? seg_len : seg_len / 2),
        pieces_(seg_len <= 48 ? dwell_len : 2 * dwell_len), input_shift_(input_shift),
        holdin_shift_(holdin_shift) {
    const int64_t half_chips = 2 * static_cast<int64_t>(code.size());
    correlation_.assign(kLags, 0.0);
    for (int lag = 0; lag < kLags; ++lag) {
      double sum = 0.0;
      for (int64_t j = 0; j < half_chips; ++j) {
        const int first = code[j / 2] ? -1 : 1;
        const int second = code[((j + lag) % half_chips) / 2] ? -1 : 1;
        sum += first * second;
      }
      correlation_[lag] = sum / static_cast<double>(half_chips);
    }
  }

  void sample(int re, int im, int64_t half_chip, double filtered_replica) {
    segment_.push_back({std::complex<double>(requantize(re, input_shift_), requantize(im, input_shift_)), half_chip});
    if (static_cast<int>(segment_.size()) == seg_len_) close_segment();

    const double scale = kChipScale * filtered_replica / 8.0;
    piece_ += std::complex<double>(requantize_real(re * scale, holdin_shift_),
                                   requantize_real(im * scale, holdin_shift_));
    if (++piece_fill_ == piece_len_) {
      const double energy = std::norm(piece_);
      piece_sum_ += energy;
      piece_square_ += energy * energy;
      ++piece_count_;
      dwell_energy_ += energy;
      if (++dwell_fill_ == pieces_) {
        dwells_.push_back(dwell_energy_);
        dwell_energy_ = 0.0;
        dwell_fill_ = 0;
      }
      piece_ = {0.0, 0.0};
      piece_fill_ = 0;
    }
  }

  double floor_sum() const { return floor_sum_; }
  double floor_per_segment() const { return floor_sum_ / std::max<uint64_t>(segments_, 1); }
  double energy_per_piece() const { return piece_sum_ / std::max<uint64_t>(piece_count_, 1); }
  uint64_t pieces() const { return piece_count_; }
  uint64_t segments() const { return segments_; }
  double piece_spread() const {
    const double mean = energy_per_piece();
    return std::sqrt(std::max(0.0, piece_square_ / std::max<uint64_t>(piece_count_, 1) - mean * mean));
  }
  const std::vector<double> &dwells() const { return dwells_; }
  const std::vector<double> &floors() const { return floors_; }

  // Ratio of the hold-in energy to the floor of a dwell of the same sample count
  double ratio() const {
    return energy_per_piece() * (seg_len_ <= 48 ? 1.0 : 2.0) / floor_per_segment();
  }

 private:
  static constexpr int kLags = 64;

  struct Stored {
    std::complex<double> value;
    int64_t half_chip;
  };

  void close_segment() {
    double sum = 0.0;
    for (size_t n = 0; n < segment_.size(); ++n) {
      sum += std::norm(segment_[n].value);
      for (size_t m = n + 1; m < segment_.size(); ++m) {
        const int64_t lag = segment_[m].half_chip - segment_[n].half_chip;
        if (lag >= kLags) finish(false, "segment spans more half-chips than the model's correlation table");
        sum += 2.0 * (segment_[n].value * std::conj(segment_[m].value)).real() * correlation_[lag];
      }
    }
    floor_sum_ += sum;
    dwell_floor_ += sum;
    if (++segments_ % dwell_len_ == 0) {
      floors_.push_back(dwell_floor_);
      dwell_floor_ = 0.0;
    }
    segment_.clear();
  }

  int seg_len_, dwell_len_, piece_len_, pieces_, input_shift_, holdin_shift_;
  double dwell_floor_ = 0.0;
  std::vector<double> floors_;
  std::vector<double> correlation_;
  std::vector<Stored> segment_;
  double floor_sum_ = 0.0;
  uint64_t segments_ = 0;
  std::complex<double> piece_{0.0, 0.0};
  int piece_fill_ = 0, dwell_fill_ = 0;
  double piece_sum_ = 0.0, piece_square_ = 0.0, dwell_energy_ = 0.0;
  uint64_t piece_count_ = 0;
  std::vector<double> dwells_;
};

struct Spread {
  double mean = 0.0, sd = 0.0;
};

Spread spread_of(const std::vector<double> &values) {
  Spread result;
  if (values.empty()) return result;
  for (double value : values) result.mean += value;
  result.mean /= static_cast<double>(values.size());
  double square = 0.0;
  for (double value : values) square += (value - result.mean) * (value - result.mean);
  result.sd = values.size() > 1 ? std::sqrt(square / static_cast<double>(values.size() - 1)) : 0.0;
  return result;
}

CodegenConfig code_config(const CaseFile &cases) {
  CodegenConfig code;
  code.chip_rate = static_cast<uint64_t>(
      std::llround(2.0 * cases.number("chip_rate", 3.08e6) / kBasebandRate * 281474976710656.0));
  code.lfsr1_taps = static_cast<uint32_t>(cases.unsigned_value("lfsr1_taps", 0x204));
  code.lfsr1_init = static_cast<uint32_t>(cases.unsigned_value("lfsr1_init", 0x3ff));
  code.lfsr1_len = static_cast<uint32_t>(cases.unsigned_value("lfsr1_stages", 10) - 1);
  code.lfsr2_taps = static_cast<uint32_t>(cases.unsigned_value("lfsr2_taps", 0x3a6));
  code.lfsr2_init = static_cast<uint32_t>(cases.unsigned_value("lfsr2_init", 0x3ff));
  code.lfsr2_len = static_cast<uint32_t>(cases.unsigned_value("lfsr2_stages", 10) - 1);
  code.gold = cases.unsigned_value("gold", 1) != 0;
  code.period = static_cast<uint32_t>(cases.unsigned_value("period", 1023));
  return code;
}

// Probability of a missed design-point hold-in dwell for a mean ratio, with the spread per dwell
// scaled from this run's dwell length to the design point's
void print_miss_figures(double noise_ratio, double signal_ratio, double spread, int dwell_len,
                        double threshold) {
  const double design_spread = spread * std::sqrt(static_cast<double>(dwell_len) / 15000.0);
  const double share = signal_ratio - noise_ratio;
  for (double loss_db : {0.0, 1.8}) {
    const double mean = noise_ratio + share * std::pow(10.0, -loss_db / 10.0);
    const double miss = 1.0 - normal_tail((threshold - mean) / design_spread);
    std::printf("design point (N 15000, spread %.5f): %.1f dB prompt loss, mean %.5f, threshold %.5f, missed "
                "dwell %.3g, two in a row %.3g\n",
                design_spread, loss_db, mean, threshold, miss, miss * miss);
  }
}

}  // namespace

int run_holdin(const Plusargs &args, const CaseFile &cases, int argc, char **argv) {
  const uint64_t seed = static_cast<uint64_t>(args.integer("seed", static_cast<int64_t>(cases.unsigned_value("seed", 1))));
  const int seg_len = static_cast<int>(args.integer("seg_len", cases.unsigned_value("seg_len", 48)));
  const int dwell_len = static_cast<int>(args.integer("dwell_len", cases.unsigned_value("dwell_len", 15000)));
  const int input_shift = static_cast<int>(cases.unsigned_value("input_shift", 7));
  const int holdin_shift = static_cast<int>(cases.unsigned_value("holdin_shift", 10));
  const uint32_t holdin_mult = static_cast<uint32_t>(cases.unsigned_value("holdin_mult", 254));
  const uint32_t holdin_misses = static_cast<uint32_t>(cases.unsigned_value("holdin_misses", 2));
  const uint64_t dwells = static_cast<uint64_t>(args.integer("holdin_dwells", cases.unsigned_value("holdin_dwells", 20)));
  const double threshold_ratio = holdin_mult / 256.0;
  // Cycles from the training decision to the CODE_PULLIN entry. In the chain at least a verify dwell
  // and its pulse come between them.
  const uint64_t entry_delay = static_cast<uint64_t>(cases.unsigned_value("holdin_entry_delay", 100));
  const CodegenConfig code = code_config(cases);
  const std::vector<uint8_t> chips = lfsr_code(code);
  const double chips_per_sample = static_cast<double>(code.chip_rate) / 562949953421312.0;
  ChainSource source(chips, cases, seed);
  const auto started = std::chrono::steady_clock::now();

  std::printf("hold-in case %s seed %llu: M %d N %d input shift %d hold-in shift %d holdin_mult %u (%.5f), "
              "%s, code error %.2f chip, %llu dwells\n",
              cases.path().c_str(), (unsigned long long)seed, seg_len, dwell_len, input_shift, holdin_shift,
              holdin_mult, threshold_ratio,
              cases.has("cn0_dbhz") ? (cases.text("cn0_dbhz") + " dB-Hz").c_str() : "noise only",
              cases.number("code_error", 0.0), (unsigned long long)dwells);

  // MODEL ALONE
  // Long runs of the model give the expected ratio and spread that the case files hold
  if (args.has("model_only")) {
    HoldinModel model(chips, seg_len, dwell_len, input_shift, holdin_shift);
    source.align(17.25, 0, chips_per_sample);
    const uint64_t samples = dwells * static_cast<uint64_t>(seg_len) * dwell_len;
    for (uint64_t n = 0; n < samples; ++n) {
      int re = 0, im = 0;
      double replica = 0.0;
      source.next(re, im, &replica);
      const double position = source.replica_position(static_cast<double>(n));
      model.sample(re, im, static_cast<int64_t>(std::floor(2.0 * position)), replica);
    }
    std::vector<double> ratios;
    const double floor = model.floor_per_segment() * dwell_len;
    for (double energy : model.dwells()) ratios.push_back(energy / floor);
    const Spread spread = spread_of(ratios);
    const double standard_error =
        model.piece_spread() / std::sqrt(static_cast<double>(model.pieces())) / model.floor_per_segment();
    std::printf("model: %llu segments, floor %.2f per segment, %llu pieces of %.2f (sd %.2f)\n",
                (unsigned long long)model.segments(), model.floor_per_segment(), (unsigned long long)model.pieces(),
                model.energy_per_piece(), model.piece_spread());
    std::printf("model ratio %.5f (standard error %.5f), %zu dwells of N %d: mean %.5f, sd %.5f, independent "
                "pieces would give sd %.5f\n",
                model.ratio(), standard_error, ratios.size(), dwell_len, spread.mean, spread.sd,
                model.piece_spread() / model.floor_per_segment() / std::sqrt(static_cast<double>(dwell_len)));
    std::vector<double> floor_ratios;
    for (double value : model.floors()) floor_ratios.push_back(value / floor);
    const Spread floor_spread = spread_of(floor_ratios);
    std::printf("floor of one dwell over the mean floor: sd %.5f over %zu dwells\n", floor_spread.sd,
                floor_ratios.size());
    if (cases.has("noise_ratio")) print_miss_figures(cases.number("noise_ratio", 0.0), model.ratio(), spread.sd,
                                                     dwell_len, threshold_ratio);
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("%llu samples in %.1f s\n", (unsigned long long)samples, seconds);
    finish(ratios.size() == dwells, ratios.size() == dwells ? "" : "fewer model dwells than planned");
  }

  // ENGINE
  if (!cases.has("expected_ratio") || !cases.has("expected_spread"))
    finish(false, "case file gives no expected_ratio or expected_spread");
  const double expected_ratio = cases.number("expected_ratio", 0.0);
  const double expected_error = cases.number("expected_ratio_error", 0.0);
  const double expected_spread = cases.number("expected_spread", 0.0);
  const double floor_spread = cases.number("expected_floor_spread", 0.0);

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  std::unique_ptr<Vapd_tb_acq> dut(new Vapd_tb_acq(context.get()));
  dut->clk = 0;
  dut->rst_n = 0;
  dut->cfg_seg_len = seg_len;
  dut->cfg_dwell_len = dwell_len;
  dut->cfg_energy_shift = 0;
  dut->cfg_input_shift = input_shift;
  dut->cfg_thresh_mult = static_cast<uint32_t>(cases.unsigned_value("thresh_mult", 67929));
  dut->cfg_floor_shift = 3;
  dut->cfg_verify_a = 2;
  dut->cfg_verify_b = 3;
  dut->cfg_holdin_misses = holdin_misses;
  dut->cfg_bin_step = 0;
  dut->cfg_bin_count = 1;
  dut->cfg_code_blocks = 1;
  dut->cfg_holdin_shift = holdin_shift;
  dut->cfg_holdin_mult = holdin_mult;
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

  CodegenModel replica(code);
  // The floor a search dwell would find on the hold-in samples themselves, from the same words
  HoldinModel paired(chips, seg_len, dwell_len, input_shift, holdin_shift);
  double paired_floor_before = 0.0;
  uint64_t paired_segments_before = 0;
  std::vector<double> paired_ratios;
  const double fill_cycles = 4096.0 / (2.0 * chips_per_sample) * kDecimation;
  const double dwell_cycles = static_cast<double>(seg_len) * dwell_len * kDecimation;
  const uint64_t watchdog = static_cast<uint64_t>(1.2 * (fill_cycles + (dwells + 3) * dwell_cycles)) + 100000;

  int state = kIdle;
  bool entry = false;
  uint64_t inputs = 0, outputs = 0;  // valid replica words in and out, idle ones included
  bool origin_set = false;
  uint64_t misaligned = 0;
  uint64_t floor = 0, threshold = 0;
  uint64_t prompt_at = UINT64_MAX;
  int prompt_re = 0, prompt_im = 0;
  uint64_t prompts = 0;
  std::vector<double> ratios;
  uint32_t misses = 0;
  bool expected_lock = true;
  uint64_t lock_check_at = UINT64_MAX, lock_mismatches = 0, lock_checks = 0, threshold_mismatches = 0;
  uint64_t cycle = 0, decided_at = UINT64_MAX;

  while (ratios.size() < dwells) {
    if (cycle > watchdog) finish(false, "cycle watchdog expired");

    // SUPERVISOR STAND-IN
    entry = false;
    if (state == kIdle && cycle == 64) {
      state = kAgcSettle;
      entry = true;
    } else if (state == kAgcSettle && cycle == 96) {
      state = kPnSearch;
      entry = true;
    } else if (state == kPnSearch && decided_at == UINT64_MAX && dut->status_dwell_count >= 1) {
      decided_at = cycle;
    } else if (state == kPnSearch && decided_at != UINT64_MAX && cycle == decided_at + entry_delay) {
      // The training dwell sets the floor, which hold-in keeps
      floor = dut->status_noise_floor;
      threshold = std::min<uint64_t>((static_cast<uint64_t>(holdin_mult) * floor) >> 8, 0xffffffffull);
      state = kCodePullin;
      entry = true;
      std::printf("cycle %llu: floor %llu from the training dwell, hold-in threshold %llu\n",
                  (unsigned long long)cycle, (unsigned long long)floor, (unsigned long long)threshold);
    }

    // BASEBAND, REPLICA AND PROMPT
    CodegenInputs in;
    in.idle = state == kIdle;
    in.valid = cycle % kDecimation == kSlot;
    if (in.valid) {
      source.next(in.re, in.im);
      ++inputs;
    }
    const Replica &word = replica.replica();
    if (word.valid) {
      const uint64_t index = outputs++;
      if (!word.idle_sample) {
        const double position = (word.phase + static_cast<double>(word.nco_phase) / 281474976710656.0) / 2.0;
        if (!origin_set) {
          source.align(position, static_cast<int64_t>(index), chips_per_sample);
          origin_set = true;
        }
        double difference = std::fmod(position - source.replica_position(static_cast<double>(index)),
                                       static_cast<double>(chips.size()));
        if (difference > 0.5 * chips.size()) difference -= chips.size();
        if (difference < -0.5 * chips.size()) difference += chips.size();
        if (std::fabs(difference) > 1e-6) ++misaligned;
      }
      if (state >= kCodePullin && !word.slewing) {
        const double position = (word.phase + static_cast<double>(word.nco_phase) / 281474976710656.0) / 2.0;
        paired.sample(word.re, word.im, static_cast<int64_t>(std::floor(2.0 * position)), 0.0);
      }
      if (state >= kCodePullin) {
        const auto despread = [&](int value) {
          const int64_t product = (static_cast<int64_t>(value) * word.shaped + 4) >> 3;
          return static_cast<int>(std::clamp<int64_t>(product, -32768, 32767));
        };
        prompt_re = despread(word.re);
        prompt_im = despread(word.im);
        prompt_at = cycle + 2;
      }
    }
    dut->ctrl_state = state;
    dut->ctrl_entry = entry;
    dut->rep_valid = word.valid;
    dut->rep_re = static_cast<uint16_t>(word.re) & 0xfff;
    dut->rep_im = static_cast<uint16_t>(word.im) & 0xfff;
    dut->rep_early = word.early;
    dut->rep_prompt = word.prompt;
    dut->rep_late = word.late;
    dut->rep_shaped = static_cast<uint8_t>(word.shaped);
    dut->rep_step = word.step;
    dut->rep_slewing = word.slewing;
    dut->rep_epoch = word.epoch;
    dut->rep_phase = word.phase;
    dut->prompt_valid = cycle == prompt_at;
    dut->prompt_re = static_cast<uint16_t>(prompt_re);
    dut->prompt_im = static_cast<uint16_t>(prompt_im);
    if (cycle == prompt_at) ++prompts;

    dut->eval();
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    if (context->gotFinish()) finish(false, "simulation stopped (assertion or $finish)");
    replica.edge(in);
    if (dut->slew_valid) finish(false, "slew request during the hold-in run");

    // HOLD-IN DWELLS
    if (state >= kCodePullin && dut->holdin_dwell_end) {
      const uint64_t energy = dut->holdin_energy;
      const double ratio = static_cast<double>(energy) / static_cast<double>(floor);
      ratios.push_back(ratio);
      const uint64_t segments = paired.segments() - paired_segments_before;
      const double paired_floor = (paired.floor_sum() - paired_floor_before) / std::max<uint64_t>(segments, 1) * dwell_len;
      paired_ratios.push_back(static_cast<double>(energy) / paired_floor);
      paired_floor_before = paired.floor_sum();
      paired_segments_before = paired.segments();
      if (dut->holdin_threshold != threshold) {
        ++threshold_mismatches;
        std::printf("hold-in dwell %zu: threshold in use %u, expected %llu from the floor\n", ratios.size(),
                    dut->holdin_threshold, (unsigned long long)threshold);
      }
      if (energy > threshold) {
        misses = 0;
        expected_lock = true;
      } else if (++misses >= std::max<uint32_t>(holdin_misses, 1)) {
        expected_lock = false;
      }
      lock_check_at = cycle + 3;
      std::printf("hold-in dwell %zu: H %llu, %.5f of the floor, %s\n", ratios.size(), (unsigned long long)energy,
                  ratio, energy > threshold ? "above the threshold" : "miss");
    }
    if (cycle == lock_check_at) {
      ++lock_checks;
      if (dut->pn_lock != expected_lock) {
        ++lock_mismatches;
        std::printf("cycle %llu: PN lock %d, expected %d\n", (unsigned long long)cycle, dut->pn_lock, expected_lock);
      }
    }
    ++cycle;
  }

  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("ran %llu cycles in %.1f s (%.0f cycles/s), %llu prompts\n", (unsigned long long)cycle, seconds,
              cycle / seconds, (unsigned long long)prompts);

  // FIGURES
  const Spread measured = spread_of(ratios);
  const double count = static_cast<double>(ratios.size());
  const double z = normal_quantile(0.9995);
  // Every dwell divides by the one floor of the training dwell, whose own spread adds to the mean's
  const double allowed = z * std::sqrt(expected_spread * expected_spread / count + expected_error * expected_error +
                                       std::pow(expected_ratio * floor_spread, 2.0));
  const Spread paired_measured = spread_of(paired_ratios);
  const double paired_allowed = z * std::sqrt(paired_measured.sd * paired_measured.sd / count +
                                              expected_error * expected_error);
  const double low = std::sqrt(chi_square_quantile(0.0005, count - 1.0) / (count - 1.0));
  const double high = std::sqrt(chi_square_quantile(0.9995, count - 1.0) / (count - 1.0));
  std::printf("hold-in energy over the floor: mean %.5f, sd per dwell %.5f over %zu dwells; model %.5f, sd %.5f\n",
              measured.mean, measured.sd, ratios.size(), expected_ratio, expected_spread);
  std::printf("mean limits %.5f to %.5f, sd limits %.5f to %.5f (99.9 %%)\n", expected_ratio - allowed,
              expected_ratio + allowed, low * expected_spread, high * expected_spread);
  std::printf("over the floor of the same samples: mean %.5f, sd per dwell %.5f, limits %.5f to %.5f (99.9 %%)\n",
              paired_measured.mean, paired_measured.sd, expected_ratio - paired_allowed,
              expected_ratio + paired_allowed);
  if (cases.has("noise_ratio"))
    print_miss_figures(cases.number("noise_ratio", 0.0), paired_measured.mean, measured.sd, dwell_len,
                       threshold_ratio);

  bool pass = true;
  std::string reason;
  auto require = [&](bool ok, const std::string &what) {
    if (!ok && pass) reason = what;
    pass = pass && ok;
  };
  require(misaligned == 0, "a replica word left the code position of the stimulus");
  require(threshold_mismatches == 0, "a hold-in dwell used a threshold other than holdin_mult times the floor");
  require(lock_checks == ratios.size() - (lock_check_at >= cycle ? 1 : 0) && lock_mismatches == 0,
          "PN lock disagrees with the hold-in energy and threshold");
  require(std::fabs(measured.mean - expected_ratio) <= allowed, "mean hold-in ratio outside the model's limits");
  require(std::fabs(paired_measured.mean - expected_ratio) <= paired_allowed,
          "hold-in energy over the floor of its own samples outside the model's limits");
  require(measured.sd >= low * expected_spread && measured.sd <= high * expected_spread,
          "dwell-to-dwell spread outside the model's limits");
  finish(pass, reason);
}

}  // namespace apd
