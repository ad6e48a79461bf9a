#include <verilated.h>

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <initializer_list>
#include <memory>
#include <string>
#include <vector>

#include "../../../sw/include/apd_regs.h"
#include "Vapd_carrier.h"
#include "check.h"
#include "lock_model.h"
#include "options.h"
#include "rng.h"

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kClock = 1e9 / 3.0;
constexpr int kSlot = 16;
constexpr double kSampleRate = kClock / kSlot;
constexpr double kDopplerLsb = kClock / 4294967296.0;
constexpr int kFrontEndDelay = 21;  // samples, about 1 us
constexpr double kNoiseRms = 256.0;
constexpr int kShapedAmplitude = 64;
constexpr double kArmRmsTarget = 1448.0;
constexpr int kDopplerLatency = 28;  // cycles from the hsym strobe
constexpr int kFlagLatency = 30;
constexpr int kMetricLatency = 38;
constexpr uint64_t kFoldWindow = 9600;  // samples, about 200 updates at 216 ksym/s
constexpr int32_t kPullinBound = 1 << 17;  // V1 limit below CARRIER_TRACK, Doppler LSB

enum RxState : uint8_t {
  kPnSearch = 2,
  kPnVerify = 3,
  kCodePullin = 4,
  kCarrierSweep = 5,
  kCarrierVerify = 6,
  kCarrierTrack = 7,
  kSymbolSync = 8,
};

const char* state_name(int state) {
  switch (state) {
    case kPnSearch: return "PN_SEARCH";
    case kPnVerify: return "PN_VERIFY";
    case kCodePullin: return "CODE_PULLIN";
    case kCarrierSweep: return "CARRIER_SWEEP";
    case kCarrierVerify: return "CARRIER_VERIFY";
    case kCarrierTrack: return "CARRIER_TRACK";
    case kSymbolSync: return "SYMBOL_SYNC";
    default: return "?";
  }
}

struct Field {
  int width;
  uint64_t value;
};

// Packs struct fields, first field at the top, into a Verilator wide signal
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

double wrap_pi(double angle) { return angle - 2.0 * kPi * std::floor((angle + kPi) / (2.0 * kPi)); }

struct Gain {
  uint32_t mantissa;
  uint32_t shift;
};

// Largest 16-bit mantissa for g = mantissa * 2^-shift
Gain split_gain(double gain) {
  if (gain <= 0.0) return {0, 0};
  int shift = static_cast<int>(std::floor(std::log2(65535.0 / gain)));
  if (shift < 0) shift = 0;
  if (shift > 63) shift = 63;
  double mantissa = std::round(gain * std::ldexp(1.0, shift));
  if (mantissa > 65535.0) {
    --shift;
    mantissa = std::round(gain * std::ldexp(1.0, shift));
  }
  return {static_cast<uint32_t>(mantissa), static_cast<uint32_t>(shift)};
}

#define RESET_FIELD(reg, field) \
  static_cast<uint64_t>((APD_##reg##_RESET & APD_##reg##_##field##_MASK) >> APD_##reg##_##field##_SHIFT)

// Design-point settings, which are the register reset values, in configuration order. A
// positive lock_frac (2^-8 units) replaces the long-dump threshold.
apd::LockSettings configure_design_point(Vapd_carrier& top, int64_t lock_frac) {
  pack(top.hostif_carrier_cfg,
       {{32, RESET_FIELD(CR_SWEEP_LOW, SWEEP_LOW)},
        {32, RESET_FIELD(CR_SWEEP_HIGH, SWEEP_HIGH)},
        {24, RESET_FIELD(CR_SWEEP_STEP, SWEEP_STEP)},
        {16, RESET_FIELD(CR_PULL_K1, PULL_K1)},
        {6, RESET_FIELD(CR_PULL_K1, PULL_K1_SHIFT)},
        {16, RESET_FIELD(CR_PULL_K2, PULL_K2)},
        {6, RESET_FIELD(CR_PULL_K2, PULL_K2_SHIFT)},
        {16, RESET_FIELD(CR_TRACK_K1, TRACK_K1)},
        {6, RESET_FIELD(CR_TRACK_K1, TRACK_K1_SHIFT)},
        {16, RESET_FIELD(CR_TRACK_K2, TRACK_K2)},
        {6, RESET_FIELD(CR_TRACK_K2, TRACK_K2_SHIFT)},
        {16, RESET_FIELD(CR_TRACK_K3, TRACK_K3)},
        {6, RESET_FIELD(CR_TRACK_K3, TRACK_K3_SHIFT)},
        {5, RESET_FIELD(CR_ARM, ARM_SHIFT)},
        {16, RESET_FIELD(CR_ARM, ARM_REF)},
        {16, RESET_FIELD(CR_COHERENT, COH_REF)},
        {5, RESET_FIELD(CR_COHERENT, AGC_FAST_SHIFT)},
        {5, RESET_FIELD(CR_COHERENT, AGC_SLOW_SHIFT)},
        {12, RESET_FIELD(CR_LOCK_LEN, PRELOCK_LEN)},
        {16, RESET_FIELD(CR_LOCK_LEN, VERIFY_LEN)},
        {8, RESET_FIELD(CR_LOCK_FRAC, PRELOCK_FRAC)},
        {8, lock_frac > 0 ? static_cast<uint64_t>(lock_frac) : RESET_FIELD(CR_LOCK_FRAC, LOCK_FRAC)},
        {8, RESET_FIELD(CR_LOCK_FRAC, FALSELOCK_FRAC)},
        {16, RESET_FIELD(CR_SETTLE, SKIP_LEN)},
        {16, RESET_FIELD(CR_SETTLE, SETTLE_LEN)}});
  apd::Report::get().note("config: register reset values (design point)%s",
                          lock_frac > 0 ? ", lock_frac replaced" : "");
  return {static_cast<int>(RESET_FIELD(CR_ARM, ARM_SHIFT)),
          static_cast<int>(RESET_FIELD(CR_ARM, ARM_REF)),
          static_cast<int>(RESET_FIELD(CR_COHERENT, COH_REF)),
          static_cast<int>(RESET_FIELD(CR_COHERENT, AGC_FAST_SHIFT)),
          static_cast<int>(RESET_FIELD(CR_COHERENT, AGC_SLOW_SHIFT)),
          static_cast<int>(RESET_FIELD(CR_LOCK_LEN, VERIFY_LEN)),
          static_cast<int>(lock_frac > 0 ? lock_frac : RESET_FIELD(CR_LOCK_FRAC, LOCK_FRAC)),
          static_cast<int>(RESET_FIELD(CR_LOCK_FRAC, FALSELOCK_FRAC))};
}

// STIMULUS AND LOOP SETTINGS
struct Scenario {
  std::string name;
  double symbol_rate;
  double chip_rate;
  double cn0_db;
  double offset_hz;
  double rate_hz_s;
  double phase_cycles;
  double sweep_low_hz;
  double sweep_high_hz;
  double sweep_rate_hz_s;
  double design_cn0_db;
  double pull_bl;
  double track_bl;
  int prelock_len;
  int verify_len;
  double prelock_frac;
  double lock_frac;
  int skip_len;
  int settle_len;
  int pullin_hsyms;
  double duration_s;
  double measure_s;
  double jitter_max_deg;
  double frequency_tol_hz;
  double reset_at_s;
  double reentry_at_s;
  double relock_max_s;
  double fold_tol_hz;
  bool open_loop;
  double resume_window_s;
  double mean_max_deg;
  double capture_range_hz;
  double noise_scale;
  double phase_step_cycles;
  bool no_proportional;
  double dropout_after_s;
  bool dropout_to_sweep;
  double fast_verify_s;
  double fast_pullin_s;
  double fast_timeout_s;
  bool has_stored;
  double stored_hz;
  double prompt_loss_db;
  double near_hz;
  double track_max_s;
  std::string signal_off;
  bool hold_verify;
  bool lock_loss_to_search;
};

Scenario read_scenario(const apd::Plusargs& args) {
  Scenario s;
  s.name = args.text("case", "pullin");
  s.symbol_rate = args.number("symbol_rate", 216e3);
  s.chip_rate = args.number("chip_rate", 3.08e6);
  s.cn0_db = args.number("cn0", 60.0);
  s.offset_hz = args.number("offset", 3000.0);
  s.rate_hz_s = args.number("rate", 0.0);
  s.phase_cycles = args.number("phase", 0.3);
  s.sweep_low_hz = args.number("sweep_low", -4000.0);
  s.sweep_high_hz = args.number("sweep_high", 4000.0);
  s.sweep_rate_hz_s = args.number("sweep_rate", 120e3);
  s.design_cn0_db = args.number("design_cn0", 48.3);
  s.pull_bl = args.number("pull_bl", 1500.0);
  s.track_bl = args.number("track_bl", 500.0);
  s.prelock_len = static_cast<int>(args.integer("prelock_len", 256));
  s.verify_len = static_cast<int>(args.integer("verify_len", 1024));
  s.prelock_frac = args.number("prelock_frac", 0.30);
  s.lock_frac = args.number("lock_frac", 0.30);
  s.skip_len = static_cast<int>(args.integer("skip_len", 7200));
  s.settle_len = static_cast<int>(args.integer("settle_len", 2048));
  s.pullin_hsyms = static_cast<int>(args.integer("pullin_hsyms", 2000));
  s.duration_s = args.number("duration", 0.1);
  s.measure_s = args.number("measure", 0.02);
  s.jitter_max_deg = args.number("jitter_max", 8.0);
  s.frequency_tol_hz = args.number("frequency_tol", 5.0);
  s.mean_max_deg = args.number("mean_max", 3.0);
  s.reset_at_s = args.number("reset_at", 0.0);
  s.reentry_at_s = args.number("reentry_at", 0.0);
  s.relock_max_s = args.number("relock_max", 0.01);
  s.fold_tol_hz = args.number("fold_tol", 800.0);
  s.open_loop = args.has("open_loop");
  s.resume_window_s = args.number("resume_window", 0.004);
  s.capture_range_hz = args.number("capture_range", 3000.0);
  s.noise_scale = args.number("noise_scale", 1.0);
  s.phase_step_cycles = args.number("phase_step", 0.0);
  s.no_proportional = args.has("no_proportional");
  s.dropout_after_s = args.number("dropout_after", 0.005);
  s.dropout_to_sweep = args.text("dropout_to", "verify") == "sweep";
  s.fast_verify_s = args.number("fast_verify", 0.001);
  s.fast_pullin_s = args.number("fast_pullin", 0.001);
  s.fast_timeout_s = args.number("fast_timeout", 1.0);
  s.has_stored = args.has("stored");
  s.stored_hz = args.number("stored", 0.0);
  s.prompt_loss_db = args.number("prompt_loss", 0.0);
  s.near_hz = args.number("near", 1000.0);
  s.track_max_s = args.number("track_max", 0.0);
  s.signal_off = args.text("signal_off", "");
  s.hold_verify = args.has("hold_verify");
  s.lock_loss_to_search = args.text("lock_loss", "") == "search";
  return s;
}

// Configuration from the loop equations of the design document
apd::LockSettings configure(Vapd_carrier& top, const Scenario& s) {
  const double half_symbol = 1.0 / (2.0 * s.symbol_rate);
  const double design_snr = 2.0 * std::pow(10.0, s.design_cn0_db / 10.0) * half_symbol;
  const double coh_ref = std::round(8192.0 * design_snr / (design_snr + 2.0));
  const double g0 = coh_ref / 16.0 * 2.0 * kPi * half_symbol * kDopplerLsb;

  const double zeta = 0.7071;
  const double loop_scale = s.open_loop ? 0.0 : 1.0;
  const double omega = 2.0 * s.pull_bl / (zeta + 1.0 / (4.0 * zeta));
  const Gain pull2 = split_gain(loop_scale * std::pow(omega * half_symbol, 2) / g0);

  const double w = s.track_bl / 0.7845 * half_symbol;
  const double proportional_scale = s.no_proportional ? 0.0 : loop_scale;
  const Gain pull1 = split_gain(proportional_scale * 2.0 * zeta * omega * half_symbol / g0);
  const Gain track1 = split_gain(proportional_scale * 2.4 * w / g0);
  const Gain track2 = split_gain(loop_scale * 1.1 * w * w / g0);
  const Gain track3 = split_gain(loop_scale * w * w * w / g0);

  const double part_samples = kSampleRate * half_symbol / 2.0;
  const double part_rms = kNoiseRms * kShapedAmplitude / 8.0 * std::sqrt(part_samples);
  const int arm_shift = std::max(0, static_cast<int>(std::lround(std::log2(part_rms / kArmRmsTarget))));
  const uint32_t sweep_step =
      static_cast<uint32_t>(std::lround(s.sweep_rate_hz_s * half_symbol / kDopplerLsb * 256.0));
  const auto word = [](double hz) { return static_cast<uint64_t>(static_cast<uint32_t>(
                                        static_cast<int32_t>(std::lround(hz / kDopplerLsb)))); };
  const auto fraction = [](double value) { return static_cast<uint64_t>(std::lround(value * 256.0)); };

  pack(top.hostif_carrier_cfg,
       {{32, word(s.sweep_low_hz)}, {32, word(s.sweep_high_hz)}, {24, sweep_step},
        {16, pull1.mantissa},       {6, pull1.shift},             {16, pull2.mantissa},
        {6, pull2.shift},           {16, track1.mantissa},        {6, track1.shift},
        {16, track2.mantissa},      {6, track2.shift},            {16, track3.mantissa},
        {6, track3.shift},          {5, static_cast<uint64_t>(arm_shift)},
        {16, 8192},                 {16, static_cast<uint64_t>(coh_ref)},
        {5, 8},                     {5, 11},
        {12, static_cast<uint64_t>(s.prelock_len)},  {16, static_cast<uint64_t>(s.verify_len)},
        {8, fraction(s.prelock_frac)},               {8, fraction(s.lock_frac)},
        {8, 64},                    {16, static_cast<uint64_t>(s.skip_len)},
        {16, static_cast<uint64_t>(s.settle_len)}});

  apd::Report::get().note(
      "config: coh_ref %.0f pull %u/%u %u/%u track %u/%u %u/%u %u/%u arm_shift %d step %u",
      coh_ref, pull1.mantissa, pull1.shift, pull2.mantissa, pull2.shift, track1.mantissa,
      track1.shift, track2.mantissa, track2.shift, track3.mantissa, track3.shift, arm_shift,
      sweep_step);
  return {arm_shift, 8192, static_cast<int>(coh_ref), 8, 11, s.verify_len,
          static_cast<int>(fraction(s.lock_frac)), 64};
}

// Despread signal, the front-end NCO and the AGC-free baseband
class Baseband {
 public:
  Baseband(const Scenario& s, uint64_t seed)
      : s_(s), rng_(seed, "carrier_smoke"),
        amplitude_(kNoiseRms * std::sqrt(2.0 * std::pow(10.0, (s.cn0_db - s.prompt_loss_db) / 10.0) /
                                         kSampleRate)),
        delay_(kFrontEndDelay, 0) {}

  struct Sample {
    int re;
    int im;
    int shaped;
    bool ends_half_symbol;
    bool second_half;
    double phase_error;  // 2φ, radians
    double phase;        // φ, radians, not wrapped
    double true_frequency;
  };

  Sample next(int32_t doppler) {
    const double t = static_cast<double>(index_) / kSampleRate;
    const int64_t chip = static_cast<int64_t>(std::floor(t * s_.chip_rate));
    if (chip != chip_index_) {
      chip_index_ = chip;
      chip_value_ = rng_.bit() ? -1 : 1;
    }
    const int64_t half = static_cast<int64_t>(std::floor(t * 2.0 * s_.symbol_rate));
    if (half / 2 != symbol_index_) {
      symbol_index_ = half / 2;
      data_ = rng_.bit() ? -1 : 1;
    }
    const int manchester = (half % 2 == 0) ? data_ : -data_;
    const double t_next = static_cast<double>(index_ + 1) / kSampleRate;
    const int64_t half_next = static_cast<int64_t>(std::floor(t_next * 2.0 * s_.symbol_rate));

    const double true_cycles =
        s_.offset_hz * t + 0.5 * s_.rate_hz_s * t * t + s_.phase_cycles + phase_step_;
    const double error = 2.0 * kPi * (true_cycles - nco_cycles_);
    const double level = signal_on_ ? amplitude_ * chip_value_ * manchester : 0.0;
    const auto quantize = [](double value) {
      const long rounded = std::lround(value);
      return static_cast<int>(std::max(-2048L, std::min(2047L, rounded)));
    };

    Sample out;
    const double noise = kNoiseRms * s_.noise_scale;
    out.re = quantize(level * std::cos(error) + noise * rng_.normal());
    out.im = quantize(level * std::sin(error) + noise * rng_.normal());
    out.shaped = chip_value_ * kShapedAmplitude;
    out.ends_half_symbol = half_next != half;
    out.second_half = (half % 2) != 0;
    out.phase_error = wrap_pi(2.0 * error);
    out.phase = error;
    out.true_frequency = s_.offset_hz + s_.rate_hz_s * t;

    // The NCO advances by the Doppler word of about 1 us ago on every clk
    delay_.push_back(doppler);
    const int32_t applied = delay_.front();
    delay_.pop_front();
    nco_cycles_ += static_cast<double>(applied) * kSlot / 4294967296.0;
    ++index_;
    return out;
  }

  void step_phase(double cycles) { phase_step_ += cycles; }
  void set_signal(bool on) { signal_on_ = on; }

 private:
  const Scenario& s_;
  apd::Rng rng_;
  double amplitude_;
  std::deque<int32_t> delay_;
  uint64_t index_ = 0;
  int64_t chip_index_ = -1;
  int64_t symbol_index_ = -1;
  int chip_value_ = 1;
  int data_ = 1;
  double nco_cycles_ = 0.0;
  double phase_step_ = 0.0;
  bool signal_on_ = true;
};

uint64_t pack_replica(const Baseband::Sample& sample) {
  uint64_t word = 0;
  word |= 1ULL << 59;
  word |= static_cast<uint64_t>(sample.re & 0xfff) << 47;
  word |= static_cast<uint64_t>(sample.im & 0xfff) << 35;
  word |= static_cast<uint64_t>(sample.shaped & 0xff) << 24;
  return word;
}

int expected_prompt(int value, int shaped) {
  const int scaled = (value * shaped + 4) >> 3;
  return std::min(scaled, 32767);
}

struct Rejection {
  double time;
  double nco_hz;
  int direction;  // sweep direction before the stop, known only with the loop open
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  apd::Plusargs args(argc, argv);
  apd::Report& report = apd::Report::get();
  const Scenario s = read_scenario(args);
  const uint64_t seed = static_cast<uint64_t>(args.integer("seed", 1));

  auto top = std::make_unique<Vapd_carrier>(context.get());
  const std::string settings = args.text("settings", "computed");
  apd::LockSettings lock_settings{};
  if (settings == "design_point") {
    lock_settings = configure_design_point(*top, args.integer("lock_frac_word", 0));
  } else if (settings == "computed") {
    lock_settings = configure(*top, s);
  } else {
    report.fail("unknown settings %s", settings.c_str());
    return report.finish();
  }
  Baseband baseband(s, seed);
  apd::Rng timing_rng(seed, "hsym_delay");
  const uint32_t sweep_step_word =
      settings == "design_point"
          ? static_cast<uint32_t>(RESET_FIELD(CR_SWEEP_STEP, SWEEP_STEP))
          : static_cast<uint32_t>(std::lround(s.sweep_rate_hz_s / (2.0 * s.symbol_rate) / kDopplerLsb * 256.0));

  const uint64_t total_samples = static_cast<uint64_t>(s.duration_s * kSampleRate);
  // The run length is the cycle watchdog of a test that waits for tracking
  apd::Watchdog watchdog(total_samples * kSlot);
  bool measurement_done = false;
  report.note("case %s: %.0f sym/s, %.1f dB-Hz, offset %.1f Hz, rate %.1f Hz/s, %.3f s",
              s.name.c_str(), s.symbol_rate, s.cn0_db, s.offset_hz, s.rate_hz_s, s.duration_s);

  // RESET
  top->rst_n = 0;
  top->clk = 0;
  top->codegen_carrier_replica = 0;
  top->symsync_carrier_hsym = 0;
  top->supervisor_carrier_ctrl = static_cast<uint8_t>(kCodePullin << 4);
  for (int cycle = 0; cycle < 4; ++cycle) {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
  }
  top->rst_n = 1;

  int state = kCodePullin;
  bool entry = true;
  uint64_t cycle = 0;
  // Averaged Doppler word: it may change only within a few cycles of a held update
  bool locks_held = false, held_before = false, reset_before = false;
  int32_t last_average = 0;
  uint64_t average_changes_unheld = 0;
  // The first held update after a reset or a restart below PN_VERIFY has weight one, so the mean
  // then equals the Doppler word of that update
  bool average_primed = false;
  uint64_t average_prime_errors = 0;
  int32_t recent_words[4] = {0, 0, 0, 0};
  uint64_t pullin_hsyms = 0;
  uint64_t prompt_count = 0;
  uint64_t prompt_errors = 0;
  uint64_t samples_in = 0;
  bool doppler_nonzero_early = false;
  bool prelock_seen = false;
  bool lock_seen = false;
  bool settled_seen = false;
  int prelock_rises = 0;
  int lock_losses = 0;
  double prelock_time = -1.0, lock_time = -1.0, settled_time = -1.0;
  double settled_start = -1.0;
  bool last_prelock = false, last_lock = false;
  int last_falselocks = 0;
  std::vector<Rejection> rejections;
  std::vector<Rejection> failures;
  std::vector<double> doppler_after_reject;

  double sweep_reach_hz = 0.0;
  bool reset_pending = false;
  bool reset_done = false;
  bool outputs_quiet_in_reset = true;
  bool reentry_done = false;
  double reentry_time = 0.0;
  std::deque<double> recent_doppler;
  double before_mean = 0.0;
  double after_sum = 0.0;
  uint64_t after_count = 0;
  int32_t disturbance_doppler = 0;
  double reacquire_excursion_hz = 0.0;
  uint64_t hsym_cycle = 0;
  int32_t last_doppler = 0;
  int32_t last_sweep_doppler = 0;
  int sweep_direction = 1;
  int direction_at_prelock = 1;
  const double resume_window =
      s.name == "falselock" ? s.skip_len / (2.0 * s.symbol_rate) : s.resume_window_s;
  uint64_t latency_errors = 0;
  uint64_t doppler_updates = 0;
  uint64_t flag_changes = 0;
  double verify_sum = 0.0;
  uint64_t verify_count = 0;
  double phase_sum = 0.0, phase_square = 0.0, frequency_error_sum = 0.0;
  uint64_t measured = 0;

  // Prompt phase φ against the Costas point held at the start of the window, in 1 ms blocks
  constexpr uint64_t kBlock = 20833;
  double costas_point = 0.0;
  int slips = 0;
  double phi_square = 0.0, cos_sum = 0.0, block_square = 0.0, worst_block = 0.0;
  uint64_t block_count = 0;

  // Slips in the first 20 ms after each entry into CARRIER_TRACK
  constexpr double kEntryWindow = 0.02;
  double entry_time = -1.0, entry_point = 0.0;
  int entries = 0, entry_slips = 0;
  int metric_now = 0;
  int metric_before_step = 0;
  double phase_step_time = -1.0;
  bool phase_stepped = false;

  // Fast reacquisition, with the supervisor store and the pass played by the bench
  const auto word = [](double hz) { return static_cast<int32_t>(std::lround(hz / kDopplerLsb)); };
  bool fast = false;
  bool fast_done = false;
  bool fast_reentered = false;
  bool stored_valid = s.has_stored;
  int32_t stored = s.has_stored ? word(s.stored_hz) : 0;
  int32_t dropout_stored = 0;
  double state_time = 0.0;
  double dropout_time = -1.0;
  double fast_sweep_time = -1.0;
  uint64_t cycles_in_state = 0;
  uint64_t held_checked = 0, held_errors = 0;
  uint64_t fast_updates = 0, fast_update_errors = 0;
  int fast_locks = 0;
  uint64_t resumed_updates = 0, resumed_errors = 0;
  int resumed_sign = 0;
  double fast_prelock_time = -1.0;

  // Loop frequency bound in CARRIER_SWEEP and CARRIER_VERIFY
  int32_t pullin_high = 0, pullin_low = 0;
  uint64_t outside_bound = 0;
  int failed_verifications = 0;

  // Verifications judged by their mean NCO frequency against the signal
  int near_failures = 0, far_locks = 0;
  double sweep_start_time = -1.0, track_time = -1.0;

  // Lock metric of each long dump, as the status shows it
  std::vector<double> verify_metrics, monitor_metrics;
  int verify_retries = 0;
  bool verify_dump_open = false;

  // Sweep capture, from 0.5 ms means of the Doppler word against the signal before the first lock
  constexpr uint64_t kHoldBlock = 10417;
  constexpr double kHoldTolerance = 300.0;  // Hz, the sweep alone stays this close for about 5 ms
  double hold_sum = 0.0;
  uint64_t hold_count = 0;
  int hold_blocks = 0, hold_run = 0, hold_longest = 0;
  const bool trace = args.has("trace");
  double trace_sum = 0.0, trace_phase = 0.0;
  uint64_t trace_count = 0;
  const int32_t sweep_low_word = word(s.sweep_low_hz);
  const int32_t sweep_high_word = word(s.sweep_high_hz);

  // Long dumps against the lock model, each checked at the flag and metric latencies
  struct DumpCheck {
    uint64_t end_cycle;  // strobe of the last update
    apd::LockModel::Outcome outcome;
    int metric_before;
    int restart_state;  // CARRIER_SWEEP or below, entered before the metric is due
  };
  const bool check_metric = s.name == "metric";
  apd::LockModel lock_model(lock_settings);
  bool model_running = true;
  std::deque<DumpCheck> dump_checks;
  uint64_t gain_checked = 0, gain_errors = 0;
  uint64_t flags_checked = 0, flag_errors = 0;
  uint64_t metrics_checked = 0, metric_errors = 0, metric_stray = 0;
  int restarted_dumps = 0, restarted_flat = 0;
  const std::string restart_kind = args.text("restart_kind", "verify");
  const apd::LockModel::Phase restart_phase = restart_kind == "second"    ? apd::LockModel::Phase::kSecondVerify
                                              : restart_kind == "monitor" ? apd::LockModel::Phase::kMonitor
                                                                          : apd::LockModel::Phase::kVerify;
  const bool restart_below = args.text("restart_to", "sweep") == "below";

  // After a reset or a carrier loss the acquisition is judged again from the start
  const auto start_over = [&](int32_t doppler_before) {
    prelock_seen = lock_seen = settled_seen = false;
    prelock_time = lock_time = settled_time = settled_start = -1.0;
    lock_losses = 0;
    last_prelock = last_lock = false;
    sweep_reach_hz = 0.0;
    disturbance_doppler = doppler_before;
    reacquire_excursion_hz = 0.0;
    phase_sum = phase_square = frequency_error_sum = 0.0;
    measured = 0;
  };

  for (uint64_t sample_index = 0; sample_index < total_samples; ++sample_index) {
    const int32_t doppler = static_cast<int32_t>(top->carrier_chain_doppler);
    const Baseband::Sample sample = baseband.next(doppler);
    const int hsym_delay = 1 + static_cast<int>(timing_rng.below(3));
    const double now = static_cast<double>(sample_index) / kSampleRate;

    if (!phase_stepped && phase_step_time >= 0.0 && now >= phase_step_time) {
      metric_before_step = metric_now;
      baseband.step_phase(s.phase_step_cycles);
      phase_stepped = true;
      report.note("%.4f s: carrier phase stepped by %.3f cycles", now, s.phase_step_cycles);
    }

    if (!reset_done && s.reset_at_s > 0.0 && now >= s.reset_at_s && state >= kCarrierTrack) {
      reset_pending = true;
    }

    for (int slot_cycle = 0; slot_cycle < kSlot; ++slot_cycle) {
      // Chain reset in mid-traffic, released just before the next sample arrives
      const bool in_reset = reset_pending && slot_cycle >= kSlot - 3;
      top->rst_n = in_reset ? 0 : 1;
      top->codegen_carrier_replica = slot_cycle == 0 ? pack_replica(sample) : 0;
      const bool hsym = sample.ends_half_symbol && slot_cycle == 2 + hsym_delay;
      top->symsync_carrier_hsym = hsym ? static_cast<uint8_t>(2 | (sample.second_half ? 1 : 0)) : 0;
      // The locks are held in track while carrier lock is asserted, as the supervisor sees them
      locks_held = state >= kCarrierTrack && !fast && top->carrier_supervisor_lock;
      top->supervisor_carrier_ctrl =
          static_cast<uint8_t>((state << 4) | (entry ? 8 : 0) | (fast ? 2 : 0) | (locks_held ? 1 : 0));
      top->supervisor_carrier_reacq = static_cast<uint64_t>(static_cast<uint32_t>(dropout_stored));
      entry = false;
      ++cycles_in_state;
      if (hsym && state == kCodePullin) ++pullin_hsyms;

      // Inputs change on the falling edge, so the assertions sample them at the next rising edge
      top->clk = 0;
      top->eval();
      context->timeInc(1);
      top->clk = 1;
      top->eval();
      context->timeInc(1);
      ++cycle;
      if (slot_cycle == 0) ++samples_in;
      if (hsym) hsym_cycle = cycle;
      if (hsym && !fast && state >= kCarrierTrack && top->carrier_supervisor_lock && !s.has_stored) {
        stored = static_cast<int32_t>(top->carrier_chain_doppler);
        stored_valid = true;
      }

      if (in_reset) {
        const bool quiet = top->carrier_chain_doppler == 0 && top->carrier_chain_prompt == 0 &&
                           !top->carrier_supervisor_prelock && !top->carrier_supervisor_lock &&
                           !top->carrier_supervisor_settled;
        if (!quiet) outputs_quiet_in_reset = false;
        if (slot_cycle == kSlot - 1) {
          report.note("%.4f s: reset in %s, restart in CODE_PULLIN", now, state_name(state));
          reset_pending = false;
          reset_done = true;
          state = kCodePullin;
          entry = true;
          pullin_hsyms = 0;
          start_over(0);
        }
        continue;
      }

      // Prompt against the despreader arithmetic
      const uint64_t prompt = top->carrier_chain_prompt;
      if ((prompt >> 32) & 1U) {
        ++prompt_count;
        if (check_metric && model_running) {
          lock_model.add_prompt(expected_prompt(sample.re, sample.shaped),
                                expected_prompt(sample.im, sample.shaped));
        }
        const int re = static_cast<int16_t>((prompt >> 16) & 0xffff);
        const int im = static_cast<int16_t>(prompt & 0xffff);
        if (slot_cycle != 1 || re != expected_prompt(sample.re, sample.shaped) ||
            im != expected_prompt(sample.im, sample.shaped)) {
          if (prompt_errors++ < 5) {
            report.fail("prompt at slot cycle %d: got %d %d, expected %d %d at cycle 1", slot_cycle,
                        re, im, expected_prompt(sample.re, sample.shaped),
                        expected_prompt(sample.im, sample.shaped));
          }
        }
      }

      // Supervisor model
      const bool prelock = top->carrier_supervisor_prelock;
      const bool lock = top->carrier_supervisor_lock;
      const bool settled = top->carrier_supervisor_settled;
      const bool prelock_rose = prelock && !last_prelock;
      const bool lock_fell = !lock && last_lock;
      const int32_t doppler_now = static_cast<int32_t>(top->carrier_chain_doppler);
      if (state == kCodePullin && !fast && cycles_in_state > 1 && doppler_now != 0) {
        doppler_nonzero_early = true;
      }

      // The stored word takes the Doppler output from the second cycle of a fast pass below the sweep
      if (fast && state < kCarrierSweep && cycles_in_state > 1) {
        ++held_checked;
        if (doppler_now != dropout_stored && held_errors++ < 5) {
          report.fail("%s of a fast pass: Doppler word %d, stored word %d", state_name(state),
                      doppler_now, dropout_stored);
        }
      }

      // With the loop open the sweep register alone drives the Doppler word
      if (doppler_now != last_doppler || (hsym_cycle != 0 && cycle == hsym_cycle + kDopplerLatency - 1)) {
        const bool update = hsym_cycle != 0 && cycle == hsym_cycle + kDopplerLatency - 1;
        if (update && fast && state >= kCarrierSweep && s.open_loop) {
          ++fast_updates;
          if (doppler_now != dropout_stored && fast_update_errors++ < 5) {
            report.fail("%s of a fast pass: Doppler word %d after an update, stored word %d",
                        state_name(state), doppler_now, dropout_stored);
          }
        }
        if (update && fast_reentered && s.open_loop && resumed_updates < 200) {
          ++resumed_updates;
          const int64_t moved = static_cast<int64_t>(doppler_now) - dropout_stored;
          if (resumed_sign == 0) resumed_sign = moved >= 0 ? 1 : -1;
          const int64_t expected = resumed_sign * static_cast<int64_t>(resumed_updates) *
                                   static_cast<int64_t>(sweep_step_word) / 256;
          if (std::llabs(moved - expected) > 1 && resumed_errors++ < 5) {
            report.fail("sweep after the fast pass: update %llu moved %lld LSB from the stored word, expected %lld",
                        static_cast<unsigned long long>(resumed_updates), static_cast<long long>(moved),
                        static_cast<long long>(expected));
          }
        }
      }

      // Loop frequency in the pull-in states, with the sweep range and the bound
      if ((state == kCarrierSweep || state == kCarrierVerify) && cycles_in_state > 1) {
        pullin_high = std::max(pullin_high, doppler_now);
        pullin_low = std::min(pullin_low, doppler_now);
        if (s.no_proportional && (doppler_now > sweep_high_word + kPullinBound ||
                                  doppler_now < sweep_low_word - kPullinBound - 1)) {
          if (outside_bound++ < 5) {
            report.fail("%s: Doppler word %d outside the sweep range %d to %d and the bound of %d",
                        state_name(state), doppler_now, sweep_low_word, sweep_high_word, kPullinBound);
          }
        }
      }

      // Update latencies, counted from the cycle of the hsym strobe
      if (doppler_now != last_doppler && state >= kCarrierSweep) {
        if (cycle - hsym_cycle + 1 != kDopplerLatency && latency_errors++ < 5) {
          report.fail("Doppler word changed %llu cycles after hsym, expected %d",
                      static_cast<unsigned long long>(cycle - hsym_cycle + 1), kDopplerLatency);
        }
        ++doppler_updates;
      }
      last_doppler = doppler_now;
      if (prelock != last_prelock || lock != last_lock) {
        if (cycle - hsym_cycle + 1 != kFlagLatency && latency_errors++ < 5) {
          report.fail("lock flags changed %llu cycles after hsym, expected %d",
                      static_cast<unsigned long long>(cycle - hsym_cycle + 1), kFlagLatency);
        }
        ++flag_changes;
      }

      // With the loop open the Doppler word is the sweep register itself
      if (state == kCarrierSweep && !prelock && doppler_now != last_sweep_doppler) {
        sweep_direction = doppler_now > last_sweep_doppler ? 1 : -1;
        last_sweep_doppler = doppler_now;
      }
      if (prelock && !last_prelock) direction_at_prelock = sweep_direction;
      if (state == kCarrierSweep && !prelock_seen) {
        sweep_reach_hz = std::max(sweep_reach_hz, std::fabs(doppler_now * kDopplerLsb));
      }
      if (prelock && !last_prelock && fast && fast_prelock_time < 0.0) fast_prelock_time = now;
      if (prelock && !last_prelock) {
        ++prelock_rises;
        verify_dump_open = true;
        if (!prelock_seen) prelock_time = now;
        prelock_seen = true;
      }
      // A monitor dump that fails in track clears lock as well and is counted as a lock loss
      if (!prelock && last_prelock && !lock && !last_lock) {
        ++failed_verifications;
        const double verify_mean = verify_count ? verify_sum / verify_count : 0.0;
        const bool near = std::fabs(verify_mean - sample.true_frequency) < s.near_hz;
        if (near) ++near_failures;
        failures.push_back({now, verify_mean, direction_at_prelock});
        report.note("verification failed at %.4f s, mean NCO in verify %.1f Hz, signal %.1f Hz", now,
                    verify_mean, sample.true_frequency);
      }
      if (lock && !last_lock && !lock_seen) {
        lock_seen = true;
        lock_time = now;
        const double verify_mean = verify_count ? verify_sum / verify_count : 0.0;
        if (std::fabs(verify_mean - sample.true_frequency) >= s.near_hz) ++far_locks;
        // Three quarters into the first monitor dump, which then still passes
        if (s.phase_step_cycles != 0.0) {
          phase_step_time = now + 0.75 * s.verify_len / (2.0 * s.symbol_rate);
        }
      }
      if (!lock && last_lock) ++lock_losses;
      last_prelock = prelock;
      last_lock = lock;

      // Status words, least significant first: doppler_avg, then falselock_count, arm_gain and
      // lock_metric
      const int falselocks = static_cast<int>(top->carrier_hostif_status[1] & 0xff);
      const int metric_read = static_cast<int16_t>((top->carrier_hostif_status[1] >> 24) |
                                                    ((top->carrier_hostif_status[2] & 0xff) << 8));
      const int32_t doppler_average = static_cast<int32_t>(top->carrier_hostif_status[0]);
      // The mean takes an update two cycles after the Doppler load, with the locks of the cycle between.
      // Below PN_VERIFY it is cleared.
      const bool average_cleared = state < kPnVerify && doppler_average == 0;
      if (doppler_average != last_average && !held_before && !in_reset && !reset_before && !average_cleared) {
        ++average_changes_unheld;
      }
      if (in_reset || state < kPnVerify) average_primed = false;
      if (doppler_average != last_average && !average_primed && !in_reset && !reset_before && !average_cleared) {
        bool matches = false;
        for (const int32_t word : recent_words) matches = matches || word == doppler_average;
        if (!matches) ++average_prime_errors;
        average_primed = true;
      }
      for (int index = 3; index > 0; --index) recent_words[index] = recent_words[index - 1];
      recent_words[0] = static_cast<int32_t>(top->carrier_chain_doppler);
      last_average = doppler_average;
      reset_before = in_reset;
      held_before = locks_held;

      // LOCK MODEL
      if (check_metric && model_running && hsym && state >= kCodePullin) {
        const uint32_t arm_gain = (top->carrier_hostif_status[1] >> 8) & 0xffff;
        ++gain_checked;
        if (arm_gain != lock_model.gain_high() && gain_errors++ < 5) {
          report.fail("%.4f s: arm gain %u at the strobe, model %u", now, arm_gain, lock_model.gain_high());
        }
        const apd::LockModel::Outcome outcome = lock_model.update(state >= kCarrierTrack, settled);
        if (outcome.ended) {
          dump_checks.push_back({cycle, outcome, metric_read, 0});
          const bool verify_dump = outcome.phase != apd::LockModel::Phase::kMonitor;
          if ((s.signal_off == "second" && outcome.retry) ||
              (s.signal_off == "monitor" && verify_dump && outcome.lock)) {
            baseband.set_signal(false);
          }
        }
      }
      if (check_metric && model_running && prelock_rose && state >= kCarrierSweep &&
          lock_model.phase() == apd::LockModel::Phase::kIdle) {
        lock_model.start_verify();
      }
      for (const DumpCheck& check : dump_checks) {
        if (cycle != check.end_cycle + kFlagLatency - 1) continue;
        ++flags_checked;
        if ((prelock != check.outcome.prelock || lock != check.outcome.lock) && flag_errors++ < 5) {
          report.fail("%.4f s: after the %s dump prelock %d lock %d, model %d %d", now,
                      apd::phase_name(check.outcome.phase), prelock, lock, check.outcome.prelock,
                      check.outcome.lock);
        }
      }
      if (!dump_checks.empty() && cycle == dump_checks.front().end_cycle + kMetricLatency - 1) {
        const DumpCheck check = dump_checks.front();
        dump_checks.pop_front();
        ++metrics_checked;
        const double expected = check.outcome.metric;
        const bool counted = check.restart_state != 0 && check.outcome.phase == restart_phase &&
                             (restart_below ? check.restart_state < kCarrierSweep : check.restart_state == kCarrierSweep);
        if (counted) {
          ++restarted_dumps;
          if (std::fabs(expected - check.metric_before) < 2.0) ++restarted_flat;
        }
        report.note("%.4f s: %s dump C/P %+.5f%s, lock_metric %d, expected %.2f, %d before%s%s", now,
                    apd::phase_name(check.outcome.phase), check.outcome.ratio,
                    check.outcome.lock ? " locked" : check.outcome.retry ? " verified again" : " failed",
                    metric_read, expected, check.metric_before,
                    check.restart_state != 0 ? ", restart in " : "",
                    check.restart_state != 0 ? state_name(check.restart_state) : "");
        if (std::fabs(metric_read - expected) >= 1.0 && metric_errors++ < 10) {
          report.fail("%.4f s: lock_metric %d after the %s dump, C/P of the dump gives %.2f", now, metric_read,
                      apd::phase_name(check.outcome.phase), expected);
        }
      } else if (check_metric && metric_read != metric_now && metric_stray++ < 5) {
        report.fail("%.4f s: lock_metric changed to %d with no long dump %d cycles before", now, metric_read,
                    kMetricLatency);
      }

      if (metric_read != metric_now) {
        if (verify_dump_open) {
          verify_metrics.push_back(metric_read / 32768.0);
          verify_dump_open = false;
          // A near miss keeps preliminary lock for a second dump at the frequency the loop holds
          if (prelock && !lock) {
            ++verify_retries;
            report.note("verify dump taken again at %.4f s after C/P %.4f", now, metric_read / 32768.0);
          }
        } else if (lock_seen && state >= kCarrierTrack) {
          monitor_metrics.push_back(metric_read / 32768.0);
        }
      }
      metric_now = metric_read;
      if (state == kCarrierVerify) {
        verify_sum += doppler_now * kDopplerLsb;
        ++verify_count;
      }
      if (falselocks != last_falselocks) {
        const double verify_mean = verify_count ? verify_sum / verify_count : 0.0;
        rejections.push_back({now, verify_mean, direction_at_prelock});
        report.note("false lock rejected at %.4f s, mean NCO in verify %.1f Hz", now, verify_mean);
        last_falselocks = falselocks;
      }

      if (reentry_done && !settled_seen) {
        reacquire_excursion_hz = std::max(
            reacquire_excursion_hz, std::fabs((doppler_now - disturbance_doppler) * kDopplerLsb));
      }

      int next_state = state;
      bool next_fast = false;
      const bool dropout_due =
          s.name == "fast" && !fast_done && !fast && stored_valid &&
          ((s.has_stored && state == kCarrierSweep && now >= state_time + s.dropout_after_s) ||
           (!s.has_stored && settled_seen && now >= settled_time + s.dropout_after_s));
      if (dropout_due) {
        next_state = s.dropout_to_sweep ? kCarrierSweep : kPnVerify;
        next_fast = true;
        dropout_stored = stored;
        dropout_time = now;
        report.note("%.4f s: dropout, fast pass from %.1f Hz", now, stored * kDopplerLsb);
        start_over(doppler_now);
      } else if (fast) {
        next_fast = true;
        if (state == kPnVerify && now >= state_time + s.fast_verify_s) {
          next_state = kCodePullin;
        } else if (state == kCodePullin && now >= state_time + s.fast_pullin_s) {
          next_state = kCarrierSweep;
        } else if (state == kCarrierSweep && prelock) {
          next_state = kCarrierVerify;
        } else if (state == kCarrierSweep && now >= state_time + s.fast_timeout_s) {
          next_state = kCarrierSweep;
          next_fast = false;
          fast_reentered = true;
          report.note("%.4f s: fast pass timed out, full sweep", now);
        } else if (state == kCarrierVerify && lock) {
          next_state = kCarrierTrack;
          next_fast = false;
          ++fast_locks;
        } else if (state == kCarrierVerify && !prelock) {
          next_state = kCarrierSweep;
          next_fast = false;
        }
        if (!next_fast) fast_done = true;
      } else if (!reentry_done && s.reentry_at_s > 0.0 && now >= s.reentry_at_s &&
          state >= kCarrierTrack) {
        next_state = kCarrierSweep;
        reentry_done = true;
        reentry_time = now;
        before_mean = 0.0;
        for (double value : recent_doppler) before_mean += value;
        before_mean /= std::max<std::size_t>(1, recent_doppler.size());
        start_over(doppler_now);
      } else if (state == kCodePullin && pullin_hsyms >= static_cast<uint64_t>(s.pullin_hsyms)) {
        next_state = kCarrierSweep;
      } else if (state == kCarrierSweep && prelock) {
        next_state = kCarrierVerify;
      } else if (state == kCarrierVerify && lock && !s.hold_verify) {
        next_state = kCarrierTrack;
      } else if (state == kCarrierVerify && !prelock) {
        next_state = kCarrierSweep;
      } else if (s.lock_loss_to_search && state >= kCarrierTrack && lock_fell) {
        next_state = kPnSearch;
      } else if (state == kCarrierTrack && settled) {
        next_state = kSymbolSync;
        if (!settled_seen) {
          settled_seen = true;
          settled_time = now;
          settled_start = now + 0.002;
        }
      }
      if (next_state != state || next_fast != fast) {
        report.note("%.4f s: %s -> %s%s, NCO at %.1f Hz", now, state_name(state),
                    state_name(next_state), next_fast ? " (fast)" : "", doppler_now * kDopplerLsb);
        if (next_state == kCarrierSweep && next_fast) fast_sweep_time = now;
        if (next_state == kCarrierSweep && sweep_start_time < 0.0) sweep_start_time = now;
        if (next_state == kCarrierTrack && track_time < 0.0) track_time = now;
        if (check_metric && next_state <= kCarrierSweep) {
          for (DumpCheck& check : dump_checks) check.restart_state = next_state;
          lock_model.restart();
          baseband.set_signal(true);
          // Below CODE_PULLIN the arms stop, and the model with them
          if (next_state < kCodePullin) model_running = false;
        }
        if (s.signal_off == "verify" && next_state == kCarrierVerify) baseband.set_signal(false);
        state = next_state;
        fast = next_fast;
        entry = true;
        state_time = now;
        cycles_in_state = 0;
        verify_sum = 0.0;
        verify_count = 0;
      }
    }

    if (trace && state >= kCarrierSweep && state <= kCarrierTrack) {
      trace_sum += doppler * kDopplerLsb - sample.true_frequency;
      trace_phase += std::cos(sample.phase_error);
      if (++trace_count == kHoldBlock) {
        report.note("trace %.4f s %s: NCO %+.1f Hz from the signal, mean cos 2phi %+.3f, arm gain %.3f, prelock %d",
                    now, state_name(state), trace_sum / kHoldBlock, trace_phase / kHoldBlock,
                    ((top->carrier_hostif_status[1] >> 8) & 0xffff) / 4096.0,
                    static_cast<int>(top->carrier_supervisor_prelock));
        trace_sum = trace_phase = 0.0;
        trace_count = 0;
      }
    }

    if (!lock_seen && state == kCarrierSweep) {
      hold_sum += doppler * kDopplerLsb - sample.true_frequency;
      if (++hold_count == kHoldBlock) {
        if (std::fabs(hold_sum / kHoldBlock) < kHoldTolerance) {
          ++hold_blocks;
          hold_longest = std::max(hold_longest, ++hold_run);
        } else {
          hold_run = 0;
        }
        hold_sum = 0.0;
        hold_count = 0;
      }
    }

    // Doppler averages on both sides of a carrier loss
    if (!reentry_done) {
      recent_doppler.push_back(doppler * kDopplerLsb);
      if (recent_doppler.size() > kFoldWindow) recent_doppler.pop_front();
    } else if (after_count < kFoldWindow) {
      after_sum += doppler * kDopplerLsb;
      ++after_count;
    }

    if (state >= kCarrierTrack && entry_time < 0.0) {
      entry_time = now;
      entry_point = kPi * std::round(sample.phase / kPi);
      ++entries;
    } else if (state < kCarrierTrack) {
      entry_time = -1.0;
    }
    if (entry_time >= 0.0 && now < entry_time + kEntryWindow) {
      const double phi = sample.phase - entry_point;
      if (std::fabs(phi) > 0.5 * kPi) {
        ++entry_slips;
        entry_point += kPi * std::round(phi / kPi);
      }
    }

    // Tracking error against the stimulus
    if (settled_start >= 0.0 && now >= settled_start && now < settled_start + s.measure_s) {
      phase_sum += sample.phase_error;
      phase_square += sample.phase_error * sample.phase_error;
      if (measured == 0) costas_point = kPi * std::round(sample.phase / kPi);
      const double phi = sample.phase - costas_point;
      if (std::fabs(phi) > 0.5 * kPi) {
        ++slips;
        costas_point += kPi * std::round(phi / kPi);
      }
      const double phi_now = sample.phase - costas_point;
      phi_square += phi_now * phi_now;
      cos_sum += std::cos(phi_now);
      block_square += phi_now * phi_now;
      if (++block_count == kBlock) {
        worst_block = std::max(worst_block, std::sqrt(block_square / kBlock));
        block_square = 0.0;
        block_count = 0;
      }
      frequency_error_sum += doppler * kDopplerLsb - sample.true_frequency;
      ++measured;
    }
    // Two points after the first failed verification, where the loop is open and only the sweep moves
    if (!failures.empty() && doppler_after_reject.size() < 2) {
      const double mark = doppler_after_reject.empty() ? 0.1 : 0.6;
      if (now >= failures.front().time + mark * resume_window) {
        doppler_after_reject.push_back(doppler * kDopplerLsb);
      }
    }
    const bool disturbances_done = (s.reset_at_s <= 0.0 || reset_done) &&
                                   (s.reentry_at_s <= 0.0 || reentry_done) &&
                                   (s.name != "fast" || fast_done);
    if (s.name != "falselock" && s.name != "saturate" && s.name != "wander" && s.name != "metric" &&
        !s.open_loop &&
        disturbances_done && settled_start >= 0.0 &&
        now >= settled_start + s.measure_s) {
      measurement_done = true;
      break;
    }
  }
  if ((s.name == "pullin" || (s.name == "fast" && !s.open_loop)) && !measurement_done &&
      watchdog.expired(cycle)) {
    report.fail("watchdog: tracking not measured within %llu cycles",
                static_cast<unsigned long long>(watchdog.limit()));
  }

  // CHECKS
  report.note("%llu samples, %llu cycles, %llu prompts, prelock %.4f s, lock %.4f s, settled %.4f s",
              static_cast<unsigned long long>(samples_in), static_cast<unsigned long long>(cycle),
              static_cast<unsigned long long>(prompt_count), prelock_time, lock_time, settled_time);
  if (entries > 0) {
    report.note("%d entries into CARRIER_TRACK, %d slips of the prompt phase in the first %.0f ms after them",
                entries, entry_slips, 1e3 * kEntryWindow);
  }
  const double time_to_track = track_time >= 0.0 ? track_time - sweep_start_time : -1.0;
  report.note("acquisition: %d preliminary locks, %d failed verifications (%d within %.0f Hz of the signal), "
              "%d locks away from the signal, CARRIER_TRACK %.4f s after the sweep started",
              prelock_rises, failed_verifications, near_failures, s.near_hz, far_locks, time_to_track);
  report.note("%d verify dumps taken a second time", verify_retries);
  if (args.has("retry_min")) {
    CHECK(verify_retries >= args.integer("retry_min", 1), "a verify dump was taken a second time (%d)",
          verify_retries);
  }
  const auto summary = [&report](const char* name, const std::vector<double>& values) {
    if (values.empty()) return;
    double sum = 0.0, square = 0.0, low = values.front();
    for (double value : values) {
      sum += value;
      square += value * value;
      low = std::min(low, value);
    }
    const double mean = sum / values.size();
    const double spread = values.size() > 1 ? std::sqrt(std::max(0.0, (square - sum * mean) / (values.size() - 1))) : 0.0;
    report.note("%s lock metric C/P: %zu dumps, mean %.4f, sd %.4f, lowest %.4f", name, values.size(), mean,
                spread, low);
  };
  report.note("sweep: NCO within %.0f Hz of the signal for %.1f ms before the first lock, longest run %.1f ms",
              kHoldTolerance, 0.5 * hold_blocks, 0.5 * hold_longest);
  summary("verify", verify_metrics);
  summary("monitor", monitor_metrics);
  if (s.track_max_s > 0.0) {
    CHECK(time_to_track >= 0.0 && time_to_track < s.track_max_s,
          "CARRIER_TRACK within %.3f s of the sweep start (%.4f s)", s.track_max_s, time_to_track);
    CHECK(near_failures == 0 && far_locks == 0,
          "no verification near the signal failed (%d) and no lock away from it (%d)", near_failures,
          far_locks);
  }
  if (args.has("entry_slips")) {
    CHECK(entries > 0 && entry_slips == 0, "no slip of the prompt phase after entering CARRIER_TRACK (%d in %d entries)",
          entry_slips, entries);
  }
  CHECK(prompt_count > 0 && prompt_errors == 0, "every prompt matches the despreader arithmetic");
  CHECK(!doppler_nonzero_early, "Doppler word is zero in CODE_PULLIN");
  {
    const int32_t average = static_cast<int32_t>(top->carrier_hostif_status[0]);
    report.note("averaged Doppler word %.1f Hz, Doppler word %.1f Hz at the end", average * kDopplerLsb,
                static_cast<int32_t>(top->carrier_chain_doppler) * kDopplerLsb);
    CHECK(average_changes_unheld == 0, "averaged Doppler word frozen while the locks are not held (%llu changes)",
          static_cast<unsigned long long>(average_changes_unheld));
    CHECK(average_prime_errors == 0, "first held update sets the averaged Doppler word to the Doppler word (%llu misses)",
          static_cast<unsigned long long>(average_prime_errors));
  }
  // The saturation case holds the Doppler word at zero, so it checks only the flag latency, and an
  // open-loop fast pass that times out can pass without a preliminary lock
  CHECK((doppler_updates > 0 || s.name == "saturate") && (flag_changes > 0 || s.name == "fast") &&
            latency_errors == 0,
        "%llu Doppler updates and %llu flag changes at their documented latency",
        static_cast<unsigned long long>(doppler_updates),
        static_cast<unsigned long long>(flag_changes));

  if (s.name == "fast") {
    report.note("fast pass: dropout at %.4f s, stored word %d (%.1f Hz), full sweep %s",
                dropout_time, dropout_stored, dropout_stored * kDopplerLsb,
                fast_reentered ? "restarted" : "not needed");
    CHECK(dropout_time >= 0.0, "dropout and fast pass played");
    if (!s.dropout_to_sweep) {
      CHECK(held_checked > 0 && held_errors == 0,
            "stored word held on the Doppler output in PN_VERIFY and CODE_PULLIN (%llu cycles)",
            static_cast<unsigned long long>(held_checked));
    }
    if (s.open_loop) {
      CHECK(fast_updates > 0 && fast_update_errors == 0,
            "sweep held at the stored word in every update of the fast pass (%llu updates)",
            static_cast<unsigned long long>(fast_updates));
    } else {
      const double relock = fast_prelock_time - fast_sweep_time;
      report.note("fast pass: prelock %.4f s after CARRIER_SWEEP, NCO %.1f to %.1f Hz in the pull-in states",
                  relock, pullin_low * kDopplerLsb, pullin_high * kDopplerLsb);
      CHECK(fast_prelock_time >= 0.0 && relock < s.relock_max_s,
            "fast pass prelocked within %.4f s of CARRIER_SWEEP (%.4f s)", s.relock_max_s, relock);
      CHECK(fast_locks == 1 && !fast_reentered, "fast pass verified lock without the full sweep");
    }
    if (args.has("fast_timeout")) {
      CHECK(fast_reentered && resumed_updates >= 100 && resumed_errors == 0,
            "full sweep restarted from the stored word after the fast pass (%llu updates checked)",
            static_cast<unsigned long long>(resumed_updates));
    }
  }
  if (s.name == "wander") {
    report.note("pull-in states: Doppler word %d to %d, %d failed verifications", pullin_low, pullin_high,
                failed_verifications);
    CHECK(failed_verifications >= 3, "false preliminary locks failed verification (%d)",
          failed_verifications);
    CHECK(outside_bound == 0, "loop frequency within the sweep range and %d LSB in the pull-in states",
          kPullinBound);
    if (args.has("reach_bound")) {
      CHECK(pullin_high >= sweep_high_word + kPullinBound - 1 || pullin_low <= sweep_low_word - kPullinBound,
            "loop frequency reached the bound (%d to %d)", pullin_low, pullin_high);
    }
  }
  if (check_metric) {
    const char* target = restart_below ? "a state below CARRIER_SWEEP" : "CARRIER_SWEEP";
    CHECK(gain_checked > 0 && gain_errors == 0, "arm gain equals the AGC model at every strobe (%llu strobes)",
          static_cast<unsigned long long>(gain_checked));
    CHECK(flags_checked > 0 && flag_errors == 0, "flags after every long dump follow the model (%llu dumps)",
          static_cast<unsigned long long>(flags_checked));
    CHECK(metrics_checked > 0 && metric_errors == 0,
          "lock_metric within one LSB of 2^15 C/P of every long dump, %d cycles after its last strobe "
          "(%llu dumps, %llu wrong)",
          kMetricLatency, static_cast<unsigned long long>(metrics_checked),
          static_cast<unsigned long long>(metric_errors));
    CHECK(metric_stray == 0, "lock_metric changes only after a long dump (%llu other changes)",
          static_cast<unsigned long long>(metric_stray));
    const int restart_min = static_cast<int>(args.integer("restart_min", 1));
    CHECK(restarted_dumps >= restart_min, "%d %s dumps met a return to %s before their metric (%d required)",
          restarted_dumps, apd::phase_name(restart_phase), target, restart_min);
    CHECK(restarted_flat == 0, "each of them expects a metric at least 2 LSB from the value before it (%d do not)",
          restarted_flat);
  }

  if (s.name == "falselock" || s.name == "beatnote") {
    CHECK(!failures.empty(), "verification failed (%zu times)", failures.size());
    if (doppler_after_reject.size() == 2) {
      const double moved = doppler_after_reject[1] - doppler_after_reject[0];
      // With the loop closed the false point is met on the first pass, which goes upwards
      const int direction = s.open_loop ? failures[0].direction : 1;
      const double expected = direction * s.sweep_rate_hz_s * 0.5 * resume_window;
      CHECK(std::fabs(moved - expected) < 0.1 * std::fabs(expected),
            "sweep resumed in its direction after the failure, moved %.1f Hz, expected %.1f Hz",
            moved, expected);
    } else {
      report.fail("no sweep samples after the first failed verification");
    }
  }
  if (s.name == "falselock") {
    const double false_point = s.offset_hz - s.symbol_rate;
    CHECK(prelock_rises >= 1, "preliminary lock at the false point (%d seen)", prelock_rises);
    CHECK(!lock_seen, "false lock %.0f Hz off is never verified", s.symbol_rate);
    CHECK(!rejections.empty(), "false-lock check rejected the lock (%zu rejections)",
          rejections.size());
    for (const Rejection& rejection : rejections) {
      CHECK(std::fabs(rejection.nco_hz - false_point) < 100.0,
            "rejected lock at %.1f Hz is the false point %.1f Hz", rejection.nco_hz, false_point);
    }
  } else if (s.name == "saturate") {
    // A dump with Q = 0 has C = P, and one with I = 0 has C = -P. Both ratios
    // are out of the Q1.15 range and must read as the saturated values.
    CHECK(lock_seen, "lock verified on the noiseless carrier");
    CHECK(phase_stepped && metric_before_step == 32767,
          "lock_metric saturates at +32767 with Q = 0 (read %d before the step)",
          metric_before_step);
    CHECK(metric_now == -32767, "lock_metric saturates at -32767 with I = 0 (read %d at the end)",
          metric_now);
    CHECK(!top->carrier_supervisor_lock, "lock cleared by the dump with I = 0");
  } else if (s.name == "wander" || s.name == "metric" || (s.name == "fast" && s.open_loop)) {
    // Judged above, with no tracking to measure
  } else if (s.name == "beatnote") {
    CHECK(prelock_rises >= 1, "beat note crossed the short threshold (%d prelocks)", prelock_rises);
    CHECK(!lock_seen, "beat note never verified");
    CHECK(rejections.empty(), "beat note fails the ratio test, not the false-lock check");
    // Noise alone also crosses the short threshold now and then, and must fail in the same way
    int near_signal = 0;
    for (const Rejection& failure : failures) {
      if (std::fabs(failure.nco_hz - s.offset_hz) < 600.0) ++near_signal;
    }
    CHECK(near_signal > 0, "%d of %zu failed verifications stopped within 600 Hz of the signal",
          near_signal, failures.size());
  } else {
    if (s.reset_at_s > 0.0) {
      CHECK(reset_done && outputs_quiet_in_reset, "reset in track taken, every output zero in reset");
    }
    if (s.reentry_at_s > 0.0) {
      // The fold keeps the sweep at the last Doppler, so the search restarts there
      const double relock = prelock_time - reentry_time;
      report.note("re-acquisition: prelock %.4f s after the carrier loss, Doppler excursion %.1f Hz",
                  relock, reacquire_excursion_hz);
      CHECK(reentry_done && prelock_seen && relock < s.relock_max_s,
            "re-acquired within %.3f s of the carrier loss (prelock after %.4f s)", s.relock_max_s,
            relock);
      CHECK(after_count == kFoldWindow &&
                std::fabs(after_sum / kFoldWindow - before_mean) < s.fold_tol_hz,
            "Doppler continuous across the fold, mean %.1f Hz before and %.1f Hz after",
            before_mean, after_count ? after_sum / after_count : 0.0);
    }
    CHECK(prelock_seen, "preliminary lock asserted");
    CHECK(sweep_reach_hz > std::fabs(s.offset_hz) - s.capture_range_hz,
          "sweep carried the NCO to %.1f Hz, within %.0f Hz of the offset before the first prelock",
          sweep_reach_hz, s.capture_range_hz);
    CHECK(lock_seen, "lock verified");
    CHECK(settled_seen, "tracking settled");
    CHECK(rejections.empty(), "no false-lock rejection of the true signal (%zu)", rejections.size());
    CHECK(lock_losses == 0, "lock held after verification (%d losses)", lock_losses);
    CHECK(measured > 0, "tracking window measured");
    if (measured > 0) {
      const double mean = phase_sum / measured;
      const double rms = std::sqrt(phase_square / measured);
      const double frequency_error = frequency_error_sum / measured;
      report.note("track: 2phi mean %.2f deg, rms %.2f deg, NCO frequency error %.3f Hz",
                  mean * 180.0 / kPi, rms * 180.0 / kPi, frequency_error);
      const double cos_mean = cos_sum / measured;
      report.note("prompt phase over %.3f s: phi %.2f deg rms, worst 1 ms block %.2f deg rms, %d slips, "
                  "mean cos %.5f (%.3f dB)",
                  measured / kSampleRate, std::sqrt(phi_square / measured) * 180.0 / kPi,
                  worst_block * 180.0 / kPi, slips, cos_mean, -20.0 * std::log10(cos_mean));
      if (args.has("count_slips")) {
        CHECK(slips == 0, "no cycle slip of the prompt phase (%d)", slips);
      }
      CHECK(rms * 180.0 / kPi < s.jitter_max_deg, "2phi rms %.2f deg below %.1f deg",
            rms * 180.0 / kPi, s.jitter_max_deg);
      CHECK(std::fabs(mean * 180.0 / kPi) < s.mean_max_deg, "2phi mean %.2f deg within %.1f deg",
            mean * 180.0 / kPi, s.mean_max_deg);
      CHECK(std::fabs(frequency_error) < s.frequency_tol_hz,
            "NCO frequency within %.1f Hz of the offset (error %.3f Hz)", s.frequency_tol_hz,
            frequency_error);
    }
  }

  top->final();
  return report.finish();
}
