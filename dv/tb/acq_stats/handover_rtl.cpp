#include <verilated.h>

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vapd_tb_acq.h"
#include "bench.h"
#include "codegen_model.h"
#include "fixed_point.h"
#include "handover.h"
#include "rng.h"

using namespace apd;

namespace {

constexpr double kBasebandRate = 1e9 / 48.0;
constexpr double kWordScale = 281474976710656.0;  // 2^48
constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr int kIdle = 0;
constexpr int kAgcSettle = 1;
constexpr int kPnSearch = 2;
constexpr int kPnVerify = 3;

double wrap(double value, double span) {
  if (span <= 0.0) return value;
  double folded = std::fmod(value, span);
  if (folded < -0.5 * span) folded += span;
  if (folded >= 0.5 * span) folded -= span;
  return folded;
}

struct Trial {
  int64_t offset = 0;         // stimulus code rate over the programmed rate, 2^-48 half-chip per sample
  int64_t closed = 0;         // acq_dll_handover.rate
  double rate_error = 0.0;    // chip/s
  double phase_error = 0.0;   // chips of code left at the verified pulse
  int verify_dwells = 0;
  int verify_fails = 0;
};

}  // namespace

int run_handover_rtl(const Plusargs &args, const CaseFile &cases, int argc, char **argv) {
  // SETTINGS
  CodegenConfig code;
  const double chip_rate = cases.number("chip_rate", 3.08e6);
  code.chip_rate = static_cast<uint64_t>(std::llround(2.0 * chip_rate / kBasebandRate * kWordScale));
  code.lfsr1_taps = static_cast<uint32_t>(cases.unsigned_value("lfsr1_taps", 0x204));
  code.lfsr1_init = static_cast<uint32_t>(cases.unsigned_value("lfsr1_init", 0x3ff));
  code.lfsr1_len = static_cast<uint32_t>(cases.unsigned_value("lfsr1_stages", 10) - 1);
  code.lfsr2_taps = static_cast<uint32_t>(cases.unsigned_value("lfsr2_taps", 0x3a6));
  code.lfsr2_init = static_cast<uint32_t>(cases.unsigned_value("lfsr2_init", 0x3ff));
  code.lfsr2_len = static_cast<uint32_t>(cases.unsigned_value("lfsr2_stages", 10) - 1);
  code.gold = cases.unsigned_value("gold", 1) != 0;
  code.period = static_cast<uint32_t>(cases.unsigned_value("period", 1023));
  const uint32_t seg_len = static_cast<uint32_t>(cases.unsigned_value("seg_len", 48));
  const uint32_t dwell_len = static_cast<uint32_t>(cases.unsigned_value("dwell_len", 400));
  const uint32_t verify_a = static_cast<uint32_t>(cases.unsigned_value("verify_a", 2));
  const uint32_t verify_b = static_cast<uint32_t>(cases.unsigned_value("verify_b", 3));
  const uint32_t code_blocks = static_cast<uint32_t>(cases.unsigned_value("code_blocks", 1));
  const int64_t bin_step = static_cast<int64_t>(cases.unsigned_value("bin_step", 0));
  const int trials = static_cast<int>(args.integer("handover_trials", cases.unsigned_value("handover_trials", 4)));
  const double start_bins = cases.number("start_bins", 0.0);
  const double start_sign = cases.number("start_sign", 0.0);
  const double bin_spread = cases.number("bin_spread", 1.0);
  const double noise_rms = cases.number("noise_rms", 401.0);
  const double amplitude =
      std::sqrt(2.0 * noise_rms * noise_rms / kBasebandRate * std::pow(10.0, cases.number("cn0_dbhz", 60.0) / 10.0));
  const double doppler = cases.number("doppler", 0.0);
  const double symbol_step = cases.number("symbol_rate", 216e3) / kBasebandRate;
  const int faded_dwell = static_cast<int>(cases.unsigned_value("fade_verify_dwell", 0));  // signal off in it
  const int64_t start_delay = static_cast<int64_t>(cases.unsigned_value("code_delay", 700));
  const uint64_t seed = static_cast<uint64_t>(args.integer("seed", cases.unsigned_value("seed", 1)));
  const double per_word = kBasebandRate / kWordScale / 2.0;  // chip/s per 2^-48 half-chip per sample

  // MODEL DISTRIBUTION ON THE SAME SETTING
  HandoverFigures model;
  if (!handover_model(args, cases, model)) return 1;
  const double rate_limit = model.rate_bound + cases.number("rate_margin", 0.0);
  const double phase_limit = model.phase_bound + cases.number("phase_margin", 0.0);
  if (model.passed == 0) {
    std::printf("FAIL: no model verify passed on this setting\nFAIL\n");
    return 1;
  }

  // DUT
  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  const uint64_t dwell_cycles = uint64_t(dwell_len) * seg_len * 16;
  Bench<Vapd_tb_acq> bench(*context, uint64_t(trials) * (14 + 2 * verify_b) * (dwell_cycles + 40000) + 2000000);
  bench->cfg_seg_len = seg_len;
  bench->cfg_dwell_len = dwell_len;
  bench->cfg_energy_shift = static_cast<uint32_t>(cases.unsigned_value("energy_shift", 0));
  bench->cfg_input_shift = static_cast<uint32_t>(cases.unsigned_value("input_shift", 7));
  bench->cfg_thresh_mult = static_cast<uint32_t>(cases.unsigned_value("thresh_mult", 67929));
  bench->cfg_floor_shift = static_cast<uint32_t>(cases.unsigned_value("floor_shift", 3));
  bench->cfg_verify_a = verify_a;
  bench->cfg_verify_b = verify_b;
  bench->cfg_holdin_misses = 4;
  bench->cfg_bin_step = 0;
  bench->cfg_bin_count = 1;
  bench->cfg_code_blocks = code_blocks;
  bench->cfg_holdin_shift = 10;
  bench->cfg_holdin_mult = 320;
  bench->ctrl_state = kIdle;
  bench->ctrl_entry = 0;
  bench->ctrl_fast_reacq = 0;
  bench->reacq_window = 0;
  bench->coast_rate = 0;
  bench->prompt_valid = 0;
  bench.reset();

  CodegenModel replica(code);
  Rng rng(seed, "handover rtl");
  const uint64_t slot = rng.below(16);
  std::vector<Trial> results;
  int handover_without_verified = 0, verified_without_handover = 0, searches_abandoned = 0;

  for (int trial = 0; trial < trials; ++trial) {
    // STIMULUS OF THIS TRIAL
    const double sign = start_sign != 0 ? start_sign : (rng.bit() ? 1.0 : -1.0);
    const double bins = start_bins + bin_spread * (rng.uniform() - 0.5);
    const int64_t offset = static_cast<int64_t>(std::llround(sign * bins * static_cast<double>(bin_step)));
    uint64_t signal_acc = 0;
    bool signal_carry = false;
    int64_t signal_position = 2;
    double carrier = rng.uniform() * kTwoPi, symbol = rng.uniform();
    bool bit = rng.bit();
    std::deque<double> positions;  // signal position of each sample on its way through the replica
    double word_position = 0.0;

    int state = kIdle, next_state = kAgcSettle;
    uint64_t cycle = 0, change_at = 64;
    uint32_t dwell_count = bench->status_dwell_count;
    int verify_dwells = 0, verify_fails = 0, searches = 0;
    bool done = false;
    Trial result;
    result.offset = offset;

    while (!done) {
      // SUPERVISOR
      bool entry = false;
      if (cycle == change_at) {
        state = next_state;
        entry = true;
        change_at = UINT64_MAX;
        if (state == kAgcSettle) {
          next_state = kPnSearch;
          change_at = cycle + 32;
        }
        if (state == kPnVerify) verify_dwells = 0;
        if (state == kPnSearch && ++searches > 6) {
          ++searches_abandoned;
          break;
        }
      }
      bench->ctrl_state = state;
      bench->ctrl_entry = entry;

      // BASEBAND AND REPLICA
      CodegenInputs in;
      in.idle = state == kIdle;
      in.valid = (cycle % 16) == slot;
      in.bin = signed_bits_of(bench->rate_bin, 0, 36);
      in.slew_valid = bench->slew_valid;
      in.slew_advance = bench->slew_advance;
      in.slew_count = bench->slew_count;
      if (in.valid) {
        if (in.idle) {
          signal_acc = 0;
          signal_carry = false;
          signal_position = 2;
        } else {
          if (signal_carry) ++signal_position;
          const uint64_t sum = signal_acc + static_cast<uint64_t>(static_cast<int64_t>(code.chip_rate) + offset);
          signal_carry = (sum >> 48) & 1;
          signal_acc = sum & unsigned_max(48);
        }
        positions.push_back(static_cast<double>(signal_position) + std::ldexp(static_cast<double>(signal_acc), -48));
        const bool faded = faded_dwell > 0 && state == kPnVerify && verify_dwells + 1 == faded_dwell;
        double level = faded ? 0.0 : amplitude;
        if (replica.chip(signal_position - start_delay)) level = -level;
        if ((symbol - std::floor(symbol) < 0.5) == bit) level = -level;
        symbol += symbol_step;
        if (symbol >= 1.0) {
          symbol -= 1.0;
          bit = rng.bit();
        }
        carrier = std::fmod(carrier + kTwoPi * doppler / kBasebandRate, kTwoPi);
        const double re = level * std::cos(carrier) + noise_rms * rng.normal();
        const double im = level * std::sin(carrier) + noise_rms * rng.normal();
        in.re = static_cast<int32_t>(saturate_signed(std::llround(re), 12));
        in.im = static_cast<int32_t>(saturate_signed(std::llround(im), 12));
      }
      if (replica.replica().valid && !positions.empty()) {
        word_position = positions.front();
        positions.pop_front();
      }
      const Replica &word = replica.replica();
      bench->rep_valid = word.valid;
      bench->rep_re = static_cast<uint16_t>(word.re) & 0xfff;
      bench->rep_im = static_cast<uint16_t>(word.im) & 0xfff;
      bench->rep_early = word.early;
      bench->rep_prompt = word.prompt;
      bench->rep_late = word.late;
      bench->rep_shaped = static_cast<uint8_t>(word.shaped);
      bench->rep_step = word.step;
      bench->rep_slewing = word.slewing;
      bench->rep_epoch = word.epoch;
      bench->rep_phase = word.phase;
      bench->slew_busy = replica.busy();

      // Code delay of the newest replica word, replica less received, in half-chips
      const double received = (word.valid && !positions.empty() ? positions.front() : word_position) -
                              static_cast<double>(start_delay);
      const double lead = static_cast<double>(word.phase) + std::ldexp(static_cast<double>(word.nco_phase), -48) -
                          received;

      bench.tick();
      replica.edge(in);
      ++cycle;

      // EVENTS
      if (bench->handover_valid && !bench->verified) ++handover_without_verified;
      if (bench->status_dwell_count != dwell_count) {
        dwell_count = bench->status_dwell_count;
        if (state == kPnVerify) ++verify_dwells;
      }
      if (state == kPnSearch && bench->detect) {
        std::printf("trial %d: detection at %u, code delay %+.2f half-chips\n", trial, bench->status_peak_index,
                    wrap(lead, 2.0 * code.period));
        next_state = kPnVerify;
        change_at = cycle;
      }
      if (state == kPnVerify && bench->verify_fail) {
        std::printf("trial %d: verify failed after %d dwells, code delay %+.2f half-chips\n", trial, verify_dwells,
                    wrap(lead, 2.0 * code.period));
        ++verify_fails;
        next_state = kPnSearch;
        change_at = cycle;
      }
      if (state == kPnVerify && bench->verified) {
        if (!bench->handover_valid) ++verified_without_handover;
        result.closed = signed_bits_of(bench->handover_rate, 0, 36);
        result.rate_error = static_cast<double>(result.closed - offset) * per_word;
        result.phase_error = 0.5 * wrap(lead, 2.0 * code.period);
        result.verify_dwells = verify_dwells;
        result.verify_fails = verify_fails;
        results.push_back(result);
        std::printf("trial %d: stimulus %+.3f chip/s, closed %+.3f chip/s, error %+.3f chip/s, code left %+.3f chip, "
                    "%d verify dwells, %d failed verifies\n",
                    trial, offset * per_word, result.closed * per_word, result.rate_error, result.phase_error,
                    verify_dwells, verify_fails);
        done = true;
      }
    }

    // IDLE between trials restarts the code and makes the next dwell a training dwell
    bench->ctrl_state = kIdle;
    bench->ctrl_entry = 1;
    for (int n = 0; n < 64; ++n) {
      CodegenInputs in;
      bench->rep_valid = 0;
      bench.tick();
      replica.edge(in);
      bench->ctrl_entry = 0;
    }
  }

  // CHECKS
  bool pass = true;
  std::string reason;
  auto require = [&](bool ok, const std::string &what) {
    if (!ok && pass) reason = what;
    pass = pass && ok;
  };
  int rate_outside = 0, phase_outside = 0;
  std::vector<double> rate_errors, phase_errors;
  for (const Trial &trial : results) {
    rate_errors.push_back(trial.rate_error);
    phase_errors.push_back(trial.phase_error);
    if (std::fabs(trial.rate_error) > rate_limit) ++rate_outside;
    if (std::fabs(trial.phase_error) > phase_limit) ++phase_outside;
  }
  double mean, spread, bound;
  summarize_errors(rate_errors, mean, spread, bound);
  std::printf("engine: %zu of %d trials verified; rate error mean %+.3f sd %.3f largest %.3f chip/s (model 99 %% "
              "bound %.3f)\n",
              results.size(), trials, mean, spread, bound, model.rate_bound);
  summarize_errors(phase_errors, mean, spread, bound);
  std::printf("engine: code left mean %+.4f sd %.4f largest %.4f chip (model 99 %% bound %.4f)\n", mean, spread, bound,
              model.phase_bound);
  require(handover_without_verified == 0 && verified_without_handover == 0,
          "acq_dll_handover.valid and acq_supervisor_verified differ");
  require(searches_abandoned == 0 && static_cast<int>(results.size()) == trials, "a trial did not verify");
  require(rate_outside == 0, std::to_string(rate_outside) + " closed rates outside the model's 99 % bound");
  require(phase_outside == 0, std::to_string(phase_outside) + " start phases outside the model's 99 % bound");
  if (!reason.empty()) std::printf("FAIL: %s\n", reason.c_str());
  std::printf("%s\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
