#include <verilated.h>

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <initializer_list>
#include <memory>
#include <string>
#include <vector>

#include "Vapd_tb_dll_smoke.h"
#include "check.h"
#include "options.h"
#include "pn_code.h"
#include "rng.h"

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kClock = 1e9 / 3.0;
constexpr int kSlot = 16;
constexpr double kSampleRate = kClock / kSlot;
constexpr double kDopplerLsb = kClock / 4294967296.0;
constexpr double kCarrier = 2.1e9;
constexpr double kNoiseRms = 401.0;
constexpr int kReplicaSlot = 2;
constexpr int kHsymSlot = 8;
constexpr int kCommitLatency = 101;  // cycles from the hsym strobe to new outputs
constexpr int kPieceLen = 48;
constexpr int64_t kNcoOne = int64_t{1} << 48;

enum RxState : int {
  kIdle = 0,
  kPnSearch = 2,
  kPnVerify = 3,
  kCodePullin = 4,
  kCarrierSweep = 5,
  kCarrierVerify = 6,
  kCarrierTrack = 7
};

struct Field {
  int width;
  uint64_t value;
};

template <std::size_t Words>
void pack(VlWide<Words>& wide, std::initializer_list<Field> fields) {
  int total = 0;
  for (const Field& field : fields) total += field.width;
  for (std::size_t word = 0; word < Words; ++word) wide[word] = 0;
  int top = total;
  for (const Field& field : fields) {
    const int low = top - field.width;
    for (int bit = 0; bit < field.width; ++bit) {
      if ((field.value >> bit) & 1U) wide[(low + bit) / 32] |= 1U << ((low + bit) % 32);
    }
    top = low;
  }
}

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

uint64_t field(uint64_t word, int low, int width) { return (word >> low) & ((uint64_t{1} << width) - 1); }

// Correlators and discriminator as written in the code loop note
class DiscriminatorModel {
 public:
  void clear() {
    for (int64_t& value : sums_) value = 0;
    count_ = 0;
    power_early_ = power_late_ = 0;
  }

  void sample(int re, int im, bool early, bool late, bool cut_mode, int shift) {
    const int ve = early ? -1 : 1;
    const int vl = late ? -1 : 1;
    accumulate(sums_[0], ve * re);
    accumulate(sums_[1], ve * im);
    accumulate(sums_[2], vl * re);
    accumulate(sums_[3], vl * im);
    ++count_;
    if (cut_mode && count_ >= kPieceLen) dump(shift);
  }

  // Ends the half-symbol and returns D in 2^-15 units
  int close(int shift) {
    if (count_ > 0) dump(shift);
    const uint64_t total = power_early_ + power_late_;
    const int64_t diff = static_cast<int64_t>(power_early_) - static_cast<int64_t>(power_late_);
    power_early_ = power_late_ = 0;
    if (total == 0) return 0;
    int zeros = 0;
    while (((total << zeros) >> 40 & 1) == 0) ++zeros;
    const uint64_t divisor = ((total << zeros) >> 24) & 0x1FFFF;
    const uint64_t magnitude = ((static_cast<uint64_t>(std::llabs(diff)) << zeros) >> 24) & 0x1FFFF;
    uint64_t quotient = (magnitude << 15) / divisor;
    if (quotient > 32767) quotient = 32767;
    return diff < 0 ? -static_cast<int>(quotient) : static_cast<int>(quotient);
  }

 private:
  static void accumulate(int64_t& sum, int value) {
    sum += value;
    if (sum > (1 << 23) - 1) sum = (1 << 23) - 1;
    if (sum < -(1 << 23)) sum = -(1 << 23);
  }

  void dump(int shift) {
    uint64_t squares[4];
    for (int i = 0; i < 4; ++i) {
      int64_t value = sums_[i] >> shift;
      if (value > 32767) value = 32767;
      if (value < -32768) value = -32768;
      squares[i] = static_cast<uint64_t>(value * value);
      sums_[i] = 0;
    }
    power_early_ = std::min<uint64_t>(power_early_ + squares[0], (uint64_t{1} << 40) - 1);
    power_early_ = std::min<uint64_t>(power_early_ + squares[1], (uint64_t{1} << 40) - 1);
    power_late_ = std::min<uint64_t>(power_late_ + squares[2], (uint64_t{1} << 40) - 1);
    power_late_ = std::min<uint64_t>(power_late_ + squares[3], (uint64_t{1} << 40) - 1);
    count_ = 0;
  }

  int64_t sums_[4] = {0, 0, 0, 0};
  int count_ = 0;
  uint64_t power_early_ = 0;
  uint64_t power_late_ = 0;
};

// Chip-edge table of the shaped replica, from the front-end filter taps
std::vector<int> edge_table() {
  const std::vector<int64_t> cic = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
  const std::vector<int64_t> halfband = {-15, 0, 84, 0, -296, 0, 1251, 2048, 1251, 0, -296, 0, 84, 0, -15};
  auto convolve = [](const std::vector<int64_t>& a, const std::vector<int64_t>& b) {
    std::vector<int64_t> out(a.size() + b.size() - 1, 0);
    for (size_t i = 0; i < a.size(); ++i) {
      for (size_t j = 0; j < b.size(); ++j) out[i + j] += a[i] * b[j];
    }
    return out;
  };
  auto upsample = [](const std::vector<int64_t>& taps, size_t factor) {
    std::vector<int64_t> out((taps.size() - 1) * factor + 1, 0);
    for (size_t i = 0; i < taps.size(); ++i) out[i * factor] = taps[i];
    return out;
  };
  const std::vector<int64_t> chain = convolve(convolve(cic, upsample(halfband, 4)), upsample(halfband, 8));
  int64_t total = 0;
  for (int64_t tap : chain) total += tap;
  const size_t centre = (chain.size() - 1) / 2;
  std::vector<int> table(64);
  int64_t running = 0;
  std::vector<double> fraction(chain.size());
  for (size_t k = 0; k < chain.size(); ++k) {
    running += chain[k];
    fraction[k] = static_cast<double>(running) / static_cast<double>(total);
  }
  for (size_t i = 0; i < table.size(); ++i) {
    const double level = centre + i < fraction.size() ? fraction[centre + i] : 1.0;
    const double value = 128.0 * (level - 1.0);
    table[i] = static_cast<int>(std::floor(std::fabs(value) + 0.5)) * (value < 0 ? -1 : 1);
  }
  return table;
}

struct ReplicaExpect {
  int64_t phase;
  int early;
  int prompt;
  int late;
  int shaped;
};

struct PendingUpdate {
  uint64_t commit_cycle;
  int disc;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  apd::Plusargs args(argc, argv);
  apd::Report& report = apd::Report::get();

  // SCENARIO
  const std::string name = args.text("case", "pullin");
  const double chip_rate = args.number("chip_rate", 3.08e6);
  const double symbol_rate = args.number("symbol_rate", 216e3);
  const double cn0_db = args.number("cn0", 55.0);
  const double offset_half_chips = args.number("offset", 0.5);
  const double doppler0 = args.number("doppler", 10e3);
  const double doppler_rate = args.number("doppler_rate", 0.0);
  const double residual_hz = args.number("residual", 0.0);
  const double duration = args.number("duration", 0.1);
  const double track_at = args.number("track_at", -1.0);
  const double loss_at = args.number("loss_at", -1.0);
  const double off_at = args.number("off_at", -1.0);
  const double fast_at = args.number("fast_at", -1.0);      // PN loss in track, fast pass with a coast
  const double coast_time = args.number("coast", 0.002);    // PN_VERIFY of the fast pass, signal faded
  const double retrack_at = args.number("retrack_at", -1.0);
  const double sweep_rate = args.number("sweep_rate", 20e3);
  const double verify_time = args.number("verify_time", 0.0025);
  const double word_noise_hz = args.number("word_noise", 0.0);
  const double measure = args.number("measure", 0.03);
  const double error_max = args.number("error_max", 0.1);
  const double rate_tol = args.number("rate_tol", 0.2);
  const int corr_shift = static_cast<int>(args.integer("corr_shift", 0));
  const bool trace = args.has("trace");
  const double window = args.number("window", 0.0);  // prints the code error per window of this length
  const double window_max = args.number("window_max", 0.0);  // bound on every window mean after the first
  const double residual_rate = args.number("bin_residual", -1.0);
  apd::Rng rng(static_cast<uint64_t>(args.integer("seed", 1)), "dll_smoke");
  apd::Rng word_rng(static_cast<uint64_t>(args.integer("seed", 1)), "dll_smoke_word");

  apd::CodeSpec spec;
  spec.lfsr1_stages = 10;
  spec.lfsr1_taps = 0x204;
  spec.lfsr1_init = 0x3FF;
  spec.lfsr2_stages = 10;
  spec.lfsr2_taps = 0x3A6;
  spec.lfsr2_init = 0x3FF;
  spec.gold = true;
  spec.period = 1023;
  const std::vector<uint8_t> code = apd::make_code(spec);

  const int64_t chip_rate_word = std::llround(2.0 * chip_rate / kSampleRate * std::ldexp(1.0, 48));
  const uint64_t aid_ratio = static_cast<uint64_t>(std::llround(chip_rate / kCarrier * std::ldexp(1.0, 29)));
  const double amplitude = std::sqrt(std::pow(10.0, cn0_db / 10.0) * 2.0 * kNoiseRms * kNoiseRms / kSampleRate);
  const double hsym_step = 2.0 * symbol_rate / kSampleRate;

  report.note("case %s: %.3g chip/s, %.3g sym/s, %.1f dB-Hz, offset %.2f half-chips, Doppler %.0f Hz + %.0f Hz/s",
              name.c_str(), chip_rate, symbol_rate, cn0_db, offset_half_chips, doppler0, doppler_rate);

  auto dut = std::make_unique<Vapd_tb_dll_smoke>();
  pack(dut->tb_codegen_cfg, {{48, static_cast<uint64_t>(chip_rate_word)},
                             {20, spec.lfsr1_taps},
                             {20, spec.lfsr1_init},
                             {5, spec.lfsr1_stages - 1},
                             {20, spec.lfsr2_taps},
                             {20, spec.lfsr2_init},
                             {5, spec.lfsr2_stages - 1},
                             {1, 1},
                             {20, spec.period}});
  pack(dut->tb_dll_cfg, {{5, static_cast<uint64_t>(args.integer("pull_kp", 29))},
                         {5, static_cast<uint64_t>(args.integer("pull_ki", 15))},
                         {5, static_cast<uint64_t>(args.integer("track_kp", 26))},
                         {5, static_cast<uint64_t>(args.integer("track_ki", 8))},
                         {2, static_cast<uint64_t>(args.integer("pull_wide", 3))},
                         {8, static_cast<uint64_t>(args.integer("settle_len", 64))},
                         {16, static_cast<uint64_t>(args.integer("settle_thresh", 4096))},
                         {24, aid_ratio},
                         {4, static_cast<uint64_t>(corr_shift)}});
  // The acquisition bin carries the code Doppler at the start less a residual
  int64_t bin_word = 0;
  if (residual_rate >= 0.0) {
    const double bin_rate = chip_rate * doppler0 / kCarrier - residual_rate;
    bin_word = std::llround(2.0 * bin_rate / kSampleRate * std::ldexp(1.0, 48));
  }
  dut->tb_codegen_bin = static_cast<uint64_t>(bin_word) & ((uint64_t{1} << 36) - 1);
  dut->tb_dll_hsym = 0;
  dut->tb_dll_doppler = 0;
  dut->tb_chain_bb = 0;
  dut->tb_chain_ctrl = kIdle << 4;
  dut->tb_chain_coast = 0;
  dut->tb_dll_handover = 0;
  dut->rst_n = 0;
  dut->clk = 0;
  dut->eval();
  dut->clk = 1;
  dut->eval();
  dut->rst_n = 1;

  // STATE OF THE STIMULUS
  const uint64_t total_cycles = static_cast<uint64_t>(duration * kClock);
  const uint64_t start_cycle = 64 * kSlot;
  apd::Watchdog watchdog(total_cycles + 1000);
  int state = kIdle;
  int sample_state = kIdle;
  __int128 rx_position = 0;    // received code position, 2^-48 half-chip
  __int128 rep_position = 0;   // replica position from the rate words
  bool started = false;
  double hsym_phase = 0.0;
  int hsym_count = 0;
  bool hsym_pending = false;
  int data_sign = 1;
  double doppler_word = 0.0;
  double word_at_loss = 0.0;
  double word_noise = 0.0;
  DiscriminatorModel model;
  std::deque<PendingUpdate> updates;
  std::deque<ReplicaExpect> replica_expect;
  const std::vector<int> table = edge_table();
  const int64_t half_chip_len = static_cast<int64_t>((uint64_t{1} << 30) / (static_cast<uint64_t>(chip_rate_word) >> 28));
  uint64_t replica_failures = 0;
  uint64_t replica_checks = 0;
  uint64_t last_hsym_cycle = 0;
  int64_t last_loop = 0;
  uint64_t disc_checks = 0;
  uint64_t disc_failures = 0;
  uint64_t timing_failures = 0;
  double error_sum = 0.0;
  double error_square = 0.0;
  double error_peak = 0.0;
  double error_magnitude_sum = 0.0;
  double window_sum = 0.0, window_square = 0.0, window_magnitude = 0.0;
  uint64_t window_count = 0;
  double window_end = window;
  int window_index = 0;
  double window_worst = 0.0;
  double window_last = 0.0;
  uint64_t error_count = 0;
  double rate_sum = 0.0;
  double true_rate_sum = 0.0;
  bool settled_seen = false;
  double worst_after_switch = 0.0;
  bool fast = false;
  bool fast_done = false;
  bool coasting = false;
  bool coast_seen = false;
  int64_t coast_offset = 0;  // rate offset of the latest coast sample
  uint64_t coast_exits = 0, coast_mean_failures = 0, coast_samples = 0;
  int64_t worst_coast_step = 0;
  double coast_rate_chips = 0.0, coast_true_chips = 0.0;
  // Acquisition drops its bin at the handover, and the loop holds the handed-over rate
  bool bin_active = true;
  bool handover_pending = false;
  bool handed_over = false;
  int64_t handover_rate = 0;
  uint64_t handovers = 0, handover_failures = 0;
  // Mean of the applied offset over samples with every lock held, 2^-20 units: weight 2^-k
  // after 2^k samples, down to 2^-20
  int64_t mean = 0;
  uint64_t mean_count = 0;

  for (uint64_t cycle = 0; cycle < total_cycles; ++cycle) {
    if (watchdog.expired(cycle)) {
      report.fail("watchdog at cycle %llu", static_cast<unsigned long long>(cycle));
      break;
    }
    const double time = cycle / kClock;
    const int slot = static_cast<int>(cycle % kSlot);

    // RECEIVE STATE
    // A pass leaves PN_VERIFY one cycle after the handover, as the supervisor does after the
    // verify pass.
    bool handover = false;
    if (cycle == start_cycle) state = kPnVerify;
    if (cycle + 1 == start_cycle + 8 * kSlot) handover = true;
    if (cycle == start_cycle + 8 * kSlot) state = kCodePullin;
    if (track_at >= 0 && !fast_done && time >= track_at - verify_time && state < kCarrierVerify &&
        state >= kCodePullin && (loss_at < 0 || time < loss_at)) {
      state = kCarrierVerify;
    }
    if (track_at >= 0 && !fast_done && time >= track_at && state < kCarrierTrack && (loss_at < 0 || time < loss_at)) {
      state = kCarrierTrack;
    }
    if (loss_at >= 0 && time >= loss_at && state == kCarrierTrack) {
      state = kCarrierSweep;
      word_at_loss = doppler_word;
    }
    if (off_at >= 0 && time >= off_at) state = kPnVerify;
    if (fast_at >= 0 && !fast_done && time >= fast_at && state == kCarrierTrack) {
      state = kPnVerify;
      fast = true;
    }
    if (fast && state == kPnVerify && time >= fast_at + coast_time) {
      if (handover_pending) {
        state = kCodePullin;
        fast_done = true;
        handover_pending = false;
      } else {
        handover = true;
        handover_pending = true;
      }
    }
    if (fast && state == kCodePullin && retrack_at >= 0 && time >= retrack_at - verify_time) {
      state = kCarrierVerify;
    }
    if (fast && state == kCarrierVerify && retrack_at >= 0 && time >= retrack_at) {
      state = kCarrierTrack;
      fast = false;
    }
    coasting = fast && state == kPnVerify;
    const bool locks_held = state >= kCodePullin;
    dut->tb_chain_ctrl = static_cast<uint8_t>(state << 4 | (fast ? 2 : 0) | (locks_held ? 1 : 0));
    dut->tb_chain_coast = coasting;
    dut->tb_codegen_bin = static_cast<uint64_t>(bin_active ? bin_word : 0) & ((uint64_t{1} << 36) - 1);
    const int64_t coast_rate = sign_extend(dut->codegen_tb_coast_rate, 36);
    if (handover) {
      handover_rate = fast ? coast_rate : bin_word;
      dut->tb_dll_handover = (uint64_t{1} << 36) | (static_cast<uint64_t>(handover_rate) & ((uint64_t{1} << 36) - 1));
      ++handovers;
    } else {
      dut->tb_dll_handover = 0;
    }
    if (state <= kPnSearch) {
      mean = 0;
      mean_count = 0;
    }

    // CARRIER WORD
    const double true_doppler = doppler0 + doppler_rate * time;
    // The carrier loop is locked from CARRIER_VERIFY on, and its proportional term is modelled as
    // white noise that changes once per half-symbol.
    if (state >= kCarrierVerify || coasting) {
      doppler_word = (true_doppler + word_noise) / kDopplerLsb;
    } else if (state == kCarrierSweep && loss_at >= 0) {
      doppler_word = word_at_loss + sweep_rate * (time - loss_at) / kDopplerLsb;
    } else {
      doppler_word = 0.0;
    }
    dut->tb_dll_doppler = static_cast<uint32_t>(static_cast<int32_t>(std::llround(doppler_word)));

    // BASEBAND SAMPLE
    uint32_t bb = 0;
    if (slot == 0) {
      sample_state = state;
      if (!started && state != kIdle) {
        started = true;
        rep_position = static_cast<__int128>(2) * kNcoOne;
        rx_position = rep_position + static_cast<__int128>(std::llround(offset_half_chips * kNcoOne));
      }
      const double code_rate = 2.0 * chip_rate * (1.0 + true_doppler / kCarrier) / kSampleRate;
      const int64_t chip_index = static_cast<int64_t>(rx_position >> 49);
      const int chip = code[static_cast<size_t>(((chip_index % 1023) + 1023) % 1023)];
      const double theta = 2.0 * kPi * residual_hz * time + 0.7;
      const double value = coasting ? 0.0 : amplitude * (chip ? -1.0 : 1.0) * data_sign;
      int re = static_cast<int>(std::lround(value * std::cos(theta) + kNoiseRms * rng.normal()));
      int im = static_cast<int>(std::lround(value * std::sin(theta) + kNoiseRms * rng.normal()));
      re = std::max(-2047, std::min(2047, re));
      im = std::max(-2047, std::min(2047, im));
      bb = (1u << 24) | ((static_cast<uint32_t>(re) & 0xFFF) << 12) | (static_cast<uint32_t>(im) & 0xFFF);

      // Rate words in force at this sample move the replica for the next one
      if (started) {
        if (started && rx_position != 0) {
          const double error = static_cast<double>(rx_position - rep_position) / std::ldexp(1.0, 49);
          if (time > duration - measure) {
            error_sum += error;
            error_square += error * error;
            error_peak = std::max(error_peak, std::fabs(error));
            error_magnitude_sum += std::fabs(error);
            ++error_count;
            const int64_t offset = (coasting ? coast_rate
                                             : (bin_active ? bin_word : 0) + sign_extend(dut->dll_tb_loop, 36) +
                                                   sign_extend(dut->dll_tb_aid, 36));
            rate_sum += offset * std::ldexp(1.0, -48) * kSampleRate / 2.0;
            true_rate_sum += chip_rate * true_doppler / kCarrier;
          }
          if (window > 0.0) {
            window_sum += error;
            window_square += error * error;
            window_magnitude += std::fabs(error);
            ++window_count;
            if (time >= window_end) {
              const double window_mean = window_sum / window_count;
              report.note("window to %.3f s: mean %.4f chip, rms about the mean %.4f chip, prompt loss %.3f dB",
                          window_end, window_mean,
                          std::sqrt(std::max(0.0, window_square / window_count - window_mean * window_mean)),
                          -20.0 * std::log10(1.0 - window_magnitude / window_count));
              if (window_index > 0) window_worst = std::max(window_worst, std::fabs(window_mean));
              window_last = window_mean;
              ++window_index;
              window_sum = window_square = window_magnitude = 0.0;
              window_count = 0;
              window_end += window;
            }
          }
          if (trace && cycle % (kSlot * 20833) == 0) {
            std::printf("t %.4f state %d error %.4f loop %.3f aid %.3f true %.3f chip/s\n", time, state, error,
                        sign_extend(dut->dll_tb_loop, 36) * std::ldexp(1.0, -48) * kSampleRate / 2.0,
                        sign_extend(dut->dll_tb_aid, 36) * std::ldexp(1.0, -48) * kSampleRate / 2.0,
                        chip_rate * true_doppler / kCarrier);
          }
          if (track_at >= 0 && time > track_at && time < track_at + 0.01) {
            worst_after_switch = std::max(worst_after_switch, std::fabs(error));
          }
          if (loss_at >= 0 && time > loss_at && time < loss_at + 0.01) {
            worst_after_switch = std::max(worst_after_switch, std::fabs(error));
          }
          if (fast_done && time > fast_at + coast_time && time < fast_at + coast_time + 0.01) {
            worst_after_switch = std::max(worst_after_switch, std::fabs(error));
          }
        }
        {
          const int64_t period_half = 2 * static_cast<int64_t>(spec.period);
          const int64_t h = static_cast<int64_t>((rep_position >> 48) % period_half);
          const int64_t q = static_cast<int64_t>((rep_position >> 38) & 0x3FF);
          const int64_t k = h / 2;
          auto chip_at = [&](int64_t half_chip) {
            return static_cast<int>(code[static_cast<size_t>(((half_chip % period_half) + period_half) % period_half / 2)]);
          };
          const int64_t position = ((h & 1) << 10) | q;
          const int64_t to_start = (position * half_chip_len) >> 16;
          const int64_t to_end = ((2048 - position) * half_chip_len) >> 16;
          int magnitude = 64;
          if (chip_at(2 * k - 2) != chip_at(2 * k) && to_start < 64) magnitude += table[static_cast<size_t>(to_start)];
          if (chip_at(2 * k + 2) != chip_at(2 * k) && to_end < 64) magnitude += table[static_cast<size_t>(to_end)];
          int shaped = chip_at(2 * k) ? -magnitude : magnitude;
          shaped = std::max(-127, std::min(127, shaped));
          replica_expect.push_back({h, chip_at(h + 1), chip_at(h), chip_at(h - 1), shaped});
        }
        // A coast runs at the coast rate alone, which must be the mean of the offsets applied
        // while every lock held. Otherwise the bin, while acquisition drives it, the loop and the
        // aiding term add up.
        const int64_t offset = coasting ? coast_rate
                                        : (bin_active ? bin_word : 0) + sign_extend(dut->dll_tb_loop, 36) +
                                              sign_extend(dut->dll_tb_aid, 36);
        int64_t increment = chip_rate_word + offset;
        increment = std::max<int64_t>(0, std::min<int64_t>(increment, kNcoOne - 1));
        if (coasting) {
          ++coast_samples;
          if (coast_rate != (mean >> 20)) {
            if (coast_mean_failures == 0)
              report.note("coast rate %lld, mean of the applied offsets %lld over %llu samples",
                          static_cast<long long>(coast_rate), static_cast<long long>(mean >> 20),
                          static_cast<unsigned long long>(mean_count));
            ++coast_mean_failures;
          }
          coast_seen = true;
          coast_offset = offset;
        } else if (coast_seen) {
          coast_rate_chips = coast_offset * std::ldexp(1.0, -48) * kSampleRate / 2.0;
          coast_true_chips = chip_rate * true_doppler / kCarrier;
          ++coast_exits;
          coast_seen = false;
        }
        if (handed_over) {
          // The first sample after the handover runs at exactly the handed-over rate
          worst_coast_step = std::max<int64_t>(worst_coast_step, std::llabs(offset - handover_rate));
          if (offset != handover_rate) ++handover_failures;
          handed_over = false;
        }
        if (locks_held && !coasting) {
          mean_count = std::min<uint64_t>(mean_count + 1, (uint64_t{1} << 21) - 1);
          int shift = 0;
          while (shift < 20 && (mean_count >> (shift + 1)) != 0) ++shift;
          const int64_t limit = (int64_t{1} << 35) - 1;  // the mean takes the offset saturated to 36 bits
          const int64_t taken = std::max(-limit - 1, std::min(limit, offset));
          mean += ((taken * (int64_t{1} << 20)) - mean) >> shift;
        }
        rep_position += increment;
        rx_position += static_cast<__int128>(std::llround(code_rate * kNcoOne));
      }

      // Half-symbol boundaries and Manchester halves
      hsym_phase += hsym_step;
      if (hsym_phase >= 1.0) {
        hsym_phase -= 1.0;
        hsym_pending = true;
      }
    }
    dut->tb_chain_bb = bb;

    // HALF-SYMBOL STROBE
    dut->tb_dll_hsym = 0;
    if (slot == kHsymSlot && hsym_pending) {
      hsym_pending = false;
      ++hsym_count;
      word_noise = word_noise_hz * word_rng.normal();
      dut->tb_dll_hsym = static_cast<uint8_t>(2 | (hsym_count & 1));
      if ((hsym_count & 1) == 0) data_sign = rng.bit() ? 1 : -1;
      else data_sign = -data_sign;
      if (state >= kCodePullin && !coasting) {
        updates.push_back({cycle + kCommitLatency, model.close(corr_shift)});
        last_hsym_cycle = cycle;
      } else {
        model.clear();
      }
    }

    // REPLICA INTO THE MODEL
    const uint64_t replica = dut->codegen_tb_replica;
    if (field(replica, 59, 1)) {
      const int re = static_cast<int>(sign_extend(field(replica, 47, 12), 12));
      const int im = static_cast<int>(sign_extend(field(replica, 35, 12), 12));
      const bool slewing = field(replica, 22, 1) != 0;
      if (!replica_expect.empty()) {
        const ReplicaExpect& expect = replica_expect.front();
        ++replica_checks;
        const bool same = static_cast<int64_t>(field(replica, 0, 21)) == expect.phase &&
                          static_cast<int>(field(replica, 34, 1)) == expect.early &&
                          static_cast<int>(field(replica, 33, 1)) == expect.prompt &&
                          static_cast<int>(field(replica, 32, 1)) == expect.late &&
                          static_cast<int>(sign_extend(field(replica, 24, 8), 8)) == expect.shaped;
        if (!same) {
          if (replica_failures < 5) {
            report.note("replica phase %llu chips %d%d%d shaped %d, expected %lld %d%d%d %d",
                        static_cast<unsigned long long>(field(replica, 0, 21)),
                        static_cast<int>(field(replica, 34, 1)), static_cast<int>(field(replica, 33, 1)),
                        static_cast<int>(field(replica, 32, 1)),
                        static_cast<int>(sign_extend(field(replica, 24, 8), 8)),
                        static_cast<long long>(expect.phase), expect.early, expect.prompt, expect.late,
                        expect.shaped);
          }
          ++replica_failures;
        }
        replica_expect.pop_front();
      }
      if (state >= kCodePullin && !slewing && !coasting) {
        model.sample(re, im, field(replica, 34, 1) != 0, field(replica, 32, 1) != 0, state < kCarrierTrack,
                     corr_shift);
      }
    }
    if (state < kCodePullin) {
      model.clear();
      updates.clear();
    }

    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    if (handover) {
      bin_active = false;
      handed_over = true;
    }

    // OUTPUTS AFTER THE EDGE
    const int64_t loop = sign_extend(dut->dll_tb_loop, 36);
    if (!updates.empty() && updates.front().commit_cycle == cycle + 1) {
      const int disc = static_cast<int>(sign_extend(field(dut->dll_tb_status, 36, 16), 16));
      ++disc_checks;
      if (disc != updates.front().disc) {
        if (disc_failures < 5) {
          report.note("discriminator %d, model %d at cycle %llu", disc, updates.front().disc,
                      static_cast<unsigned long long>(cycle));
        }
        ++disc_failures;
      }
      updates.pop_front();
    } else if (loop != last_loop && state >= kCodePullin) {
      ++timing_failures;
    }
    last_loop = loop;
    if (state < kCodePullin && !coasting && !handover && cycle > start_cycle + 2) {
      CHECK(dut->dll_tb_loop == 0 && dut->dll_tb_aid == 0 && !dut->dll_tb_settled,
            "outputs zero below CODE_PULLIN at cycle %llu", static_cast<unsigned long long>(cycle));
    }
    if (dut->dll_tb_settled) settled_seen = true;
  }

  // RESULTS
  // The run ends one sample short of the last window boundary, so that window is closed here.
  if (window > 0.0 && window_count > 0.5 * window * kSampleRate) {
    const double window_mean = window_sum / window_count;
    report.note("window to %.3f s: mean %.4f chip, rms about the mean %.4f chip, prompt loss %.3f dB", duration,
                window_mean, std::sqrt(std::max(0.0, window_square / window_count - window_mean * window_mean)),
                -20.0 * std::log10(1.0 - window_magnitude / window_count));
    if (window_index > 0) window_worst = std::max(window_worst, std::fabs(window_mean));
    window_last = window_mean;
    ++window_index;
  }
  report.note("compared %llu replica samples (phase, chips, shaped) and %llu discriminator updates with the models",
              static_cast<unsigned long long>(replica_checks), static_cast<unsigned long long>(disc_checks));
  CHECK(disc_checks > 100, "discriminator updates compared: %llu", static_cast<unsigned long long>(disc_checks));
  CHECK(disc_failures == 0, "discriminator equals the model on every update (%llu mismatches)",
        static_cast<unsigned long long>(disc_failures));
  CHECK(timing_failures == 0, "loop output changes only %d cycles after a strobe (%llu other changes)",
        kCommitLatency, static_cast<unsigned long long>(timing_failures));
  CHECK(replica_checks > 10000, "replica samples compared: %llu", static_cast<unsigned long long>(replica_checks));
  CHECK(replica_failures == 0, "replica phase, chips and shaped value follow the rate words (%llu mismatches)",
        static_cast<unsigned long long>(replica_failures));
  if (fast_at >= 0) {
    report.note("fast passes %llu, coast samples %llu", static_cast<unsigned long long>(coast_exits),
                static_cast<unsigned long long>(coast_samples));
    report.note("coast rate %.2f chip/s, true %.2f chip/s", coast_rate_chips, coast_true_chips);
    CHECK(coast_exits == 1, "one coast ended (%llu)", static_cast<unsigned long long>(coast_exits));
    CHECK(coast_samples > 0 && coast_mean_failures == 0,
          "every coast sample runs at the mean of the offsets applied with the locks held (%llu differ)",
          static_cast<unsigned long long>(coast_mean_failures));
  }
  {
    const uint64_t expected = fast_at >= 0 ? 2 : 1;
    CHECK(handovers == expected, "%llu handovers (%llu expected)", static_cast<unsigned long long>(handovers),
          static_cast<unsigned long long>(expected));
    CHECK(handover_failures == 0, "the first sample after every handover runs at the handed-over rate (step %lld)",
          static_cast<long long>(worst_coast_step));
  }
  if (off_at < 0) {
    const double mean = error_count ? error_sum / error_count : 1.0;
    const double rms = error_count ? std::sqrt(error_square / error_count) : 1.0;
    const double spread = std::sqrt(std::max(0.0, rms * rms - mean * mean));
    const double prompt = error_count ? 1.0 - error_magnitude_sum / error_count : 0.0;
    report.note("code error over the last %.0f ms: mean %.4f chip, rms %.4f chip, peak %.4f chip", measure * 1e3,
                mean, rms, error_peak);
    report.note("rms about the mean %.4f chip, prompt loss of rectangular chips %.3f dB", spread,
                -20.0 * std::log10(std::max(prompt, 1e-9)));
    CHECK(std::fabs(mean) < error_max / 2 && rms < error_max, "code error mean %.4f rms %.4f within %.3f chip",
          mean, rms, error_max);
    const double rate = error_count ? rate_sum / error_count : 0.0;
    const double true_rate = error_count ? true_rate_sum / error_count : 0.0;
    report.note("code Doppler: bin, loop and aiding %.3f chip/s, true %.3f chip/s", rate, true_rate);
    CHECK(std::fabs(rate - true_rate) <= rate_tol * std::fabs(true_rate) + 0.5,
          "code Doppler %.3f chip/s within %.0f%% of %.3f chip/s", rate, rate_tol * 100, true_rate);
    CHECK(settled_seen, "settled flag raised");
  }
  if (window_max > 0.0) {
    report.note("largest window mean after the first window %.4f chip, last window %.4f chip", window_worst,
                window_last);
    CHECK(window_index >= 3, "code error windows measured: %d", window_index);
    CHECK(window_worst < window_max, "every window mean after the first below %.3f chip (largest %.4f)",
          window_max, window_worst);
  }
  if (track_at >= 0 || loss_at >= 0 || fast_at >= 0) {
    report.note("largest code error within 10 ms of a switch: %.4f chip", worst_after_switch);
    CHECK(worst_after_switch < error_max, "code error after the aiding switches %.4f chip below %.3f",
          worst_after_switch, error_max);
  }
  return report.finish();
}
