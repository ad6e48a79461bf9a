#include <verilated.h>

#include <algorithm>
#include <climits>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vapd_tb_track.h"
#include "apd_regs.h"
#include "check.h"
#include "frontend_model.h"
#include "holdin_monitor.h"
#include "if_generator.h"
#include "options.h"
#include "pn_code.h"
#include "rng.h"
#include "rx_float.h"

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kClock = 1e9 / 3.0;
constexpr int kSlot = 16;
constexpr double kSampleRate = kClock / kSlot;
constexpr double kDopplerLsb = kClock / 4294967296.0;
constexpr int kFrontEndDelay = 21;  // samples from the Doppler word to the baseband, about 1 us
constexpr double kNoiseRms = 256.0;
constexpr double kPromptScale = 64.0 / 8.0;  // shaped chip of 64 and the despreader shift
constexpr uint64_t kTraceSpacing = 48;       // samples between NCO phase readings
constexpr uint64_t kPrerollSamples = 41667;  // 2 ms of front-end output before the RTL starts
const double kRateUnit = kSampleRate / 2.0 * std::ldexp(1.0, -48);  // chip/s per code rate LSB

enum RxState : int {
  kPnVerify = 3,
  kCodePullin = 4,
  kCarrierSweep = 5,
  kCarrierVerify = 6,
  kCarrierTrack = 7,
  kSymbolSync = 8,
  kDataValid = 9,
};

const char *state_name(int state) {
  switch (state) {
    case kPnVerify: return "PN_VERIFY";
    case kCodePullin: return "CODE_PULLIN";
    case kCarrierSweep: return "CARRIER_SWEEP";
    case kCarrierVerify: return "CARRIER_VERIFY";
    case kCarrierTrack: return "CARRIER_TRACK";
    case kSymbolSync: return "SYMBOL_SYNC";
    case kDataValid: return "DATA_VALID";
    default: return "?";
  }
}

double wrap_pi(double angle) { return angle - 2.0 * kPi * std::floor((angle + kPi) / (2.0 * kPi)); }
double degrees(double radians) { return radians * 180.0 / kPi; }

// CONFIGURATION FIELDS
struct FieldSpec {
  const char *name;
  int width;
};

using Fields = std::map<std::string, uint64_t>;

#define RESET_FIELD(reg, field) \
  ((uint64_t{APD_##reg##_RESET} & APD_##reg##_##field##_MASK) >> APD_##reg##_##field##_SHIFT)

// Struct members in declaration order, the first one at the top of the packed word
const std::vector<FieldSpec> kCodegenFields = {
    {"cg_chip_rate", 48}, {"cg_lfsr1_taps", 20}, {"cg_lfsr1_init", 20},
    {"cg_lfsr1_len", 5},  {"cg_lfsr2_taps", 20}, {"cg_lfsr2_init", 20},
    {"cg_lfsr2_len", 5},  {"cg_gold", 1},        {"cg_period", 20}};

const std::vector<FieldSpec> kDllFields = {
    {"dll_pull_kp_shift", 5}, {"dll_pull_ki_shift", 5},  {"dll_track_kp_shift", 5},
    {"dll_track_ki_shift", 5}, {"dll_pull_wide", 2},     {"dll_settle_len", 8},
    {"dll_settle_thresh", 16},
    {"dll_aid_ratio", 24},     {"dll_corr_shift", 4}};

const std::vector<FieldSpec> kCarrierFields = {
    {"cr_sweep_low", 32},     {"cr_sweep_high", 32},   {"cr_sweep_step", 24},
    {"cr_pull_k1", 16},       {"cr_pull_k1_shift", 6}, {"cr_pull_k2", 16},
    {"cr_pull_k2_shift", 6},  {"cr_track_k1", 16},     {"cr_track_k1_shift", 6},
    {"cr_track_k2", 16},      {"cr_track_k2_shift", 6}, {"cr_track_k3", 16},
    {"cr_track_k3_shift", 6}, {"cr_arm_shift", 5},     {"cr_arm_ref", 16},
    {"cr_coh_ref", 16},       {"cr_agc_fast_shift", 5}, {"cr_agc_slow_shift", 5},
    {"cr_prelock_len", 12},   {"cr_verify_len", 16},   {"cr_prelock_frac", 8},
    {"cr_lock_frac", 8},      {"cr_falselock_frac", 8}, {"cr_skip_len", 16},
    {"cr_settle_len", 16}};

const std::vector<FieldSpec> kSymsyncFields = {
    {"ss_hsym_rate", 32},    {"ss_timing_kp_shift", 5}, {"ss_timing_ki_shift", 5},
    {"ss_dttl_kp_shift", 5}, {"ss_dttl_ki_shift", 5},   {"ss_dttl_window", 2},
    {"ss_arm_shift", 4},     {"ss_settle_len", 16},     {"ss_settle_thresh", 16},
    {"ss_scan_len", 12},     {"ss_notrans_len", 16},    {"ss_lock_shift", 4},
    {"ss_lock_thresh", 16},  {"ss_ambig_len", 12},      {"ss_ambig_margin", 8},
    {"ss_amp_ref", 8},       {"ss_amp_shift", 4}};

// Register reset values, which are the design-point settings
Fields reset_fields() {
  Fields f;
  f["cg_chip_rate"] = (RESET_FIELD(CG_CHIP_RATE_HI, CHIP_RATE_HI) << 32) |
                      RESET_FIELD(CG_CHIP_RATE_LO, CHIP_RATE_LO);
  f["cg_lfsr1_taps"] = RESET_FIELD(CG_LFSR1_TAPS, LFSR1_TAPS);
  f["cg_lfsr1_init"] = RESET_FIELD(CG_LFSR1_INIT, LFSR1_INIT);
  f["cg_lfsr1_len"] = RESET_FIELD(CG_CODE, LFSR1_LEN);
  f["cg_lfsr2_taps"] = RESET_FIELD(CG_LFSR2_TAPS, LFSR2_TAPS);
  f["cg_lfsr2_init"] = RESET_FIELD(CG_LFSR2_INIT, LFSR2_INIT);
  f["cg_lfsr2_len"] = RESET_FIELD(CG_CODE, LFSR2_LEN);
  f["cg_gold"] = RESET_FIELD(CG_CODE, GOLD);
  f["cg_period"] = RESET_FIELD(CG_PERIOD, PERIOD);

  f["dll_pull_kp_shift"] = RESET_FIELD(DLL_GAIN, PULL_KP_SHIFT);
  f["dll_pull_ki_shift"] = RESET_FIELD(DLL_GAIN, PULL_KI_SHIFT);
  f["dll_track_kp_shift"] = RESET_FIELD(DLL_GAIN, TRACK_KP_SHIFT);
  f["dll_track_ki_shift"] = RESET_FIELD(DLL_GAIN, TRACK_KI_SHIFT);
  f["dll_pull_wide"] = RESET_FIELD(DLL_GAIN, PULL_WIDE);
  f["dll_settle_len"] = RESET_FIELD(DLL_SETTLE, SETTLE_LEN);
  f["dll_settle_thresh"] = RESET_FIELD(DLL_SETTLE, SETTLE_THRESH);
  f["dll_aid_ratio"] = RESET_FIELD(DLL_AID_RATIO, AID_RATIO);
  f["dll_corr_shift"] = RESET_FIELD(DLL_CORR_SHIFT, CORR_SHIFT);

  f["cr_sweep_low"] = RESET_FIELD(CR_SWEEP_LOW, SWEEP_LOW);
  f["cr_sweep_high"] = RESET_FIELD(CR_SWEEP_HIGH, SWEEP_HIGH);
  f["cr_sweep_step"] = RESET_FIELD(CR_SWEEP_STEP, SWEEP_STEP);
  f["cr_pull_k1"] = RESET_FIELD(CR_PULL_K1, PULL_K1);
  f["cr_pull_k1_shift"] = RESET_FIELD(CR_PULL_K1, PULL_K1_SHIFT);
  f["cr_pull_k2"] = RESET_FIELD(CR_PULL_K2, PULL_K2);
  f["cr_pull_k2_shift"] = RESET_FIELD(CR_PULL_K2, PULL_K2_SHIFT);
  f["cr_track_k1"] = RESET_FIELD(CR_TRACK_K1, TRACK_K1);
  f["cr_track_k1_shift"] = RESET_FIELD(CR_TRACK_K1, TRACK_K1_SHIFT);
  f["cr_track_k2"] = RESET_FIELD(CR_TRACK_K2, TRACK_K2);
  f["cr_track_k2_shift"] = RESET_FIELD(CR_TRACK_K2, TRACK_K2_SHIFT);
  f["cr_track_k3"] = RESET_FIELD(CR_TRACK_K3, TRACK_K3);
  f["cr_track_k3_shift"] = RESET_FIELD(CR_TRACK_K3, TRACK_K3_SHIFT);
  f["cr_arm_shift"] = RESET_FIELD(CR_ARM, ARM_SHIFT);
  f["cr_arm_ref"] = RESET_FIELD(CR_ARM, ARM_REF);
  f["cr_coh_ref"] = RESET_FIELD(CR_COHERENT, COH_REF);
  f["cr_agc_fast_shift"] = RESET_FIELD(CR_COHERENT, AGC_FAST_SHIFT);
  f["cr_agc_slow_shift"] = RESET_FIELD(CR_COHERENT, AGC_SLOW_SHIFT);
  f["cr_prelock_len"] = RESET_FIELD(CR_LOCK_LEN, PRELOCK_LEN);
  f["cr_verify_len"] = RESET_FIELD(CR_LOCK_LEN, VERIFY_LEN);
  f["cr_prelock_frac"] = RESET_FIELD(CR_LOCK_FRAC, PRELOCK_FRAC);
  f["cr_lock_frac"] = RESET_FIELD(CR_LOCK_FRAC, LOCK_FRAC);
  f["cr_falselock_frac"] = RESET_FIELD(CR_LOCK_FRAC, FALSELOCK_FRAC);
  f["cr_skip_len"] = RESET_FIELD(CR_SETTLE, SKIP_LEN);
  f["cr_settle_len"] = RESET_FIELD(CR_SETTLE, SETTLE_LEN);

  f["ss_hsym_rate"] = RESET_FIELD(SS_HSYM_RATE, HSYM_RATE);
  f["ss_timing_kp_shift"] = RESET_FIELD(SS_LOOP_GAIN, TIMING_KP_SHIFT);
  f["ss_timing_ki_shift"] = RESET_FIELD(SS_LOOP_GAIN, TIMING_KI_SHIFT);
  f["ss_dttl_kp_shift"] = RESET_FIELD(SS_LOOP_GAIN, DTTL_KP_SHIFT);
  f["ss_dttl_ki_shift"] = RESET_FIELD(SS_LOOP_GAIN, DTTL_KI_SHIFT);
  f["ss_dttl_window"] = RESET_FIELD(SS_DTTL, DTTL_WINDOW);
  f["ss_arm_shift"] = RESET_FIELD(SS_DTTL, ARM_SHIFT);
  f["ss_settle_len"] = RESET_FIELD(SS_SETTLE, SETTLE_LEN);
  f["ss_settle_thresh"] = RESET_FIELD(SS_SETTLE, SETTLE_THRESH);
  f["ss_scan_len"] = RESET_FIELD(SS_SCAN, SCAN_LEN);
  f["ss_notrans_len"] = RESET_FIELD(SS_SCAN, NOTRANS_LEN);
  f["ss_lock_shift"] = RESET_FIELD(SS_LOCK, LOCK_SHIFT);
  f["ss_lock_thresh"] = RESET_FIELD(SS_LOCK, LOCK_THRESH);
  f["ss_ambig_len"] = RESET_FIELD(SS_AMBIGUITY, AMBIG_LEN);
  f["ss_ambig_margin"] = RESET_FIELD(SS_AMBIGUITY, AMBIG_MARGIN);
  f["ss_amp_ref"] = RESET_FIELD(SS_AMPLITUDE, AMP_REF);
  f["ss_amp_shift"] = RESET_FIELD(SS_AMPLITUDE, AMP_SHIFT);
  return f;
}

int64_t signed_field(uint64_t value, int width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

uint64_t doppler_word(double hz) {
  return static_cast<uint32_t>(static_cast<int32_t>(std::lround(hz / kDopplerLsb)));
}

// Settings files name fields as above, and sweep limits in Hz as cr_sweep_low_hz and
// cr_sweep_high_hz. Every line must name a known field and parse.
bool load_settings(const std::string &path, Fields &fields) {
  apd::CaseFile file(path);
  apd::Report &report = apd::Report::get();
  if (!file.ok()) {
    report.fail("cannot read settings file %s", path.c_str());
    return false;
  }
  std::ifstream stream(path);
  std::string line;
  bool ok = true;
  while (std::getline(stream, line)) {
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream words(line);
    std::string key, text;
    if (!(words >> key)) continue;
    if (!(words >> text)) {
      report.fail("settings %s: no value for %s", path.c_str(), key.c_str());
      ok = false;
      continue;
    }
    if (key == "cr_sweep_low_hz" || key == "cr_sweep_high_hz") {
      char *end = nullptr;
      const double hz = std::strtod(text.c_str(), &end);
      if (!end || *end != '\0') {
        report.fail("settings %s: cannot parse %s", path.c_str(), line.c_str());
        ok = false;
        continue;
      }
      fields[key.substr(0, key.size() - 3)] = doppler_word(hz);
      continue;
    }
    uint64_t value = 0;
    if (!fields.count(key) || !apd::parse_unsigned(text, value)) {
      report.fail("settings %s: unknown field or bad value in '%s'", path.c_str(), line.c_str());
      ok = false;
      continue;
    }
    fields[key] = value;
  }
  return ok;
}

template <std::size_t Words>
void pack(VlWide<Words> &port, const std::vector<FieldSpec> &specs, const Fields &fields) {
  int total = 0;
  for (const FieldSpec &spec : specs) total += spec.width;
  for (std::size_t word = 0; word < Words; ++word) port[word] = 0;
  int top = total;
  for (const FieldSpec &spec : specs) {
    const int low = top - spec.width;
    const uint64_t value = fields.at(spec.name);
    for (int bit = 0; bit < spec.width; ++bit) {
      if ((value >> bit) & 1U) port[(low + bit) / 32] |= 1U << ((low + bit) % 32);
    }
    top = low;
  }
}

double gain_value(const Fields &f, const std::string &name) {
  return static_cast<double>(f.at(name)) * std::ldexp(1.0, -static_cast<int>(f.at(name + "_shift")));
}

apd::RxFloatConfig model_config(const Fields &f) {
  apd::RxFloatConfig c;
  c.sweep_low = static_cast<double>(signed_field(f.at("cr_sweep_low"), 32));
  c.sweep_high = static_cast<double>(signed_field(f.at("cr_sweep_high"), 32));
  c.sweep_step = static_cast<double>(f.at("cr_sweep_step")) / 256.0;
  c.pull_g1 = gain_value(f, "cr_pull_k1");
  c.pull_g2 = gain_value(f, "cr_pull_k2");
  c.track_g1 = gain_value(f, "cr_track_k1");
  c.track_g2 = gain_value(f, "cr_track_k2");
  c.track_g3 = gain_value(f, "cr_track_k3");
  c.arm_shift = static_cast<int>(f.at("cr_arm_shift"));
  c.arm_ref = static_cast<double>(f.at("cr_arm_ref"));
  c.coh_ref = static_cast<double>(f.at("cr_coh_ref"));
  c.agc_fast_shift = static_cast<int>(f.at("cr_agc_fast_shift"));
  c.agc_slow_shift = static_cast<int>(f.at("cr_agc_slow_shift"));
  c.prelock_len = static_cast<int>(f.at("cr_prelock_len"));
  c.verify_len = static_cast<int>(f.at("cr_verify_len"));
  c.prelock_frac = static_cast<double>(f.at("cr_prelock_frac")) / 256.0;
  c.lock_frac = static_cast<double>(f.at("cr_lock_frac")) / 256.0;
  c.settle_len = static_cast<int>(f.at("cr_settle_len"));
  return c;
}

// STIMULUS
struct Scenario {
  std::string name;
  double cn0_db;
  double noise_scale;  // noise against the level that sets C/N0
  double offset_hz;
  double rate_hz_s;
  double phase_cycles;
  double rf_hz;
  double symbol_offset;  // half-symbols ahead of the timing NCO at the start
  double code_start;     // chips the received code leads the replica at the start
  bool fill;
  double bin_error;  // chip/s left in the acquisition rate bin
  int pullin_hsyms;
  double duration_s;
  double settle_extra_s;
  double measure_s;
  double jitter_max_deg;
  double model_tol;
  std::vector<double> step_deg;
  double step_after_s;
  double step_spacing_s;
  int symbols;
  double bl_tol;
  bool wait_settled;
  double transient_tol;
  double code_check_after;  // s, code error blocks that end earlier are only reported
  double level_step_db;     // signal level step in track, noise unchanged
  double level_step_after;  // s after the carrier settles
  double recover_max;       // s, loop gain back within 10 % of its final value
};

std::vector<std::string> split_list(const std::string &text) {
  std::vector<std::string> items;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (!item.empty()) items.push_back(item);
  }
  return items;
}

std::vector<double> number_list(const std::string &text) {
  std::vector<double> values;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (!item.empty()) values.push_back(std::strtod(item.c_str(), nullptr));
  }
  return values;
}

Scenario read_scenario(const apd::Plusargs &args) {
  Scenario s;
  s.name = args.text("case", "jitter");
  s.cn0_db = args.number("cn0", 54.7);
  s.noise_scale = args.number("noise_scale", 1.0);
  s.offset_hz = args.number("offset", 1000.0);
  s.rate_hz_s = args.number("rate", 500.0);
  s.phase_cycles = args.number("phase", 0.3);
  s.rf_hz = args.number("rf", 2.1e9);
  s.symbol_offset = args.number("symbol_offset", 0.0);
  s.code_start = args.number("code_start", 0.0);
  s.fill = args.has("fill");
  s.bin_error = args.number("bin_error", 0.0);
  s.pullin_hsyms = static_cast<int>(args.integer("pullin_hsyms", 500));
  s.duration_s = args.number("duration", 0.2);
  s.settle_extra_s = args.number("settle_extra", 0.005);
  s.measure_s = args.number("measure", 0.05);
  s.jitter_max_deg = args.number("jitter_max", 28.0);
  s.model_tol = args.number("model_tol", 0.10);
  s.step_deg = number_list(args.text("step_deg", ""));
  s.step_after_s = args.number("step_after", 0.005);
  s.step_spacing_s = args.number("step_spacing", 0.01);
  s.symbols = static_cast<int>(args.integer("symbols", 0));
  s.bl_tol = args.number("bl_tol", 0.10);
  s.wait_settled = args.has("wait_settled");
  s.transient_tol = args.number("transient_tol", 0.25);
  s.code_check_after = args.number("code_check_after", 0.0);
  s.level_step_db = args.number("level_step_db", 0.0);
  s.level_step_after = args.number("level_step_after", 0.02);
  s.recover_max = args.number("recover_max", 1.0);
  return s;
}

// Step response of the front-end chain (CIC, then both halfbands) at the ADC rate, normalized
// to 1, indexed from 90 samples before the edge to 90 after it
std::vector<double> chain_step_response() {
  const std::vector<double> cic = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
  const std::vector<double> halfband = {-15, 0, 84, 0, -296, 0, 1251, 2048, 1251, 0, -296, 0, 84, 0, -15};
  const auto stretch = [](const std::vector<double> &taps, int factor) {
    std::vector<double> out((taps.size() - 1) * factor + 1, 0.0);
    for (size_t i = 0; i < taps.size(); ++i) out[i * factor] = taps[i];
    return out;
  };
  const auto convolve = [](const std::vector<double> &x, const std::vector<double> &y) {
    std::vector<double> out(x.size() + y.size() - 1, 0.0);
    for (size_t i = 0; i < x.size(); ++i)
      for (size_t j = 0; j < y.size(); ++j) out[i + j] += x[i] * y[j];
    return out;
  };
  const std::vector<double> response = convolve(convolve(cic, stretch(halfband, 4)), stretch(halfband, 8));
  double total = 0.0;
  for (double tap : response) total += tap;
  std::vector<double> step(response.size());
  double partial = 0.0;
  for (size_t k = 0; k < response.size(); ++k) {
    partial += response[k];
    step[k] = partial / total;
  }
  return step;
}

// ADC samples from the harness generator through two bit-true front ends on the same samples. The
// first takes the RTL Doppler word and drives the VGA, the second takes the model's word, so both
// carrier loops see the same noise through the same chain. Phase errors are taken at the centre of
// the chain response of each output sample.
class FrontEnd {
 public:
  struct Output {
    int re = 0, im = 0;
    std::complex<double> model{0.0, 0.0};
    double error_rtl = 0.0, error_model = 0.0;
  };

  FrontEnd(const apd::SignalConfig &config, const std::vector<uint8_t> &code, uint64_t seed,
           uint32_t if_word)
      : generator_(config, code, seed), if_word_(if_word) {
    rtl_config_.if_word = if_word;
    model_config_.if_word = if_word;
    model_config_.vga_freeze = true;
    if_cycles_ = config.if_frequency / config.sample_rate;
  }

  // Runs until the next output sample with both Doppler words held
  Output next(int32_t rtl_doppler, int32_t model_doppler) {
    do {
      edge(rtl_doppler, model_doppler);
    } while (!rtl_.valid());
    Output out;
    out.re = rtl_.sample().re;
    out.im = rtl_.sample().im;
    out.model = {static_cast<double>(model_.sample().re), static_cast<double>(model_.sample().im)};
    const uint64_t centre = 16 * (rtl_.outputs() - 1) + 15 - kChainCentre;
    out.error_rtl = rtl_error_[centre % kRing];
    out.error_model = model_error_[centre % kRing];
    return out;
  }

  uint64_t outputs() const { return rtl_.outputs(); }
  unsigned vga() const { return rtl_.vga(); }

 private:
  static constexpr uint64_t kRing = 256;
  static constexpr uint64_t kChainCentre = 90;

  void edge(int32_t rtl_doppler, int32_t model_doppler) {
    const uint64_t k = generator_.cycle();
    const double signal_cycles = generator_.config().carrier_phase / (2.0 * kPi) +
                                 generator_.config().doppler * generator_.time() +
                                 0.5 * generator_.config().doppler_rate * generator_.time() *
                                     generator_.time();
    rtl_error_[k % kRing] = 2.0 * kPi * (signal_cycles - rtl_cycles_);
    model_error_[k % kRing] = 2.0 * kPi * (signal_cycles - model_cycles_);

    const int adc = generator_.next(rtl_.vga());
    rtl_.edge(adc, rtl_doppler, false, rtl_config_);
    model_.edge(adc, model_doppler, false, model_config_);

    // NCO phase beyond the nominal IF, in cycles
    const double word_cycles = static_cast<double>(if_word_) / 4294967296.0 - if_cycles_;
    rtl_cycles_ += word_cycles + rtl_doppler / 4294967296.0;
    model_cycles_ += word_cycles + model_doppler / 4294967296.0;
  }

  apd::IfGenerator generator_;
  apd::FrontendModel rtl_, model_;
  apd::FrontendConfig rtl_config_, model_config_;
  uint32_t if_word_;
  double if_cycles_ = 0.0;
  double rtl_cycles_ = 0.0, model_cycles_ = 0.0;
  double rtl_error_[kRing] = {};
  double model_error_[kRing] = {};
};

// Despread-ready baseband at the front-end output. Each chip edge passes the step response of the
// front-end chain, and the noise is white. The received code and half-symbols start where the
// replica and the timing NCO start after reset, shifted by the programmed offsets.
class Source {
 public:
  Source(const Scenario &s, const Fields &f, uint64_t seed)
      : s_(s),
        noise_(seed, "track_noise"),
        data_(seed, "track_data"),
        amplitude_(kNoiseRms * std::sqrt(2.0 * std::pow(10.0, s.cn0_db / 10.0) / kSampleRate)) {
    apd::CodeSpec spec;
    spec.lfsr1_stages = static_cast<unsigned>(f.at("cg_lfsr1_len") + 1);
    spec.lfsr1_taps = static_cast<uint32_t>(f.at("cg_lfsr1_taps"));
    spec.lfsr1_init = static_cast<uint32_t>(f.at("cg_lfsr1_init"));
    spec.lfsr2_stages = static_cast<unsigned>(f.at("cg_lfsr2_len") + 1);
    spec.lfsr2_taps = static_cast<uint32_t>(f.at("cg_lfsr2_taps"));
    spec.lfsr2_init = static_cast<uint32_t>(f.at("cg_lfsr2_init"));
    spec.gold = f.at("cg_gold") != 0;
    spec.period = static_cast<uint32_t>(f.at("cg_period"));
    code_ = apd::make_code(spec);
    step_response_ = chain_step_response();
    chip_step_ = static_cast<double>(f.at("cg_chip_rate")) * std::ldexp(1.0, -49);
    half_step_ = static_cast<double>(f.at("ss_hsym_rate")) * std::ldexp(1.0, -32);
    chip_rate_ = chip_step_ * kSampleRate;
    symbol_rate_ = half_step_ * kSampleRate / 2.0;
    code_position_ = 1.0 + s.code_start;
    half_position_ = s.symbol_offset - half_step_;
    rtl_delay_.assign(kFrontEndDelay, 0.0);
    model_delay_.assign(kFrontEndDelay, 0.0);
  }

  struct Sample {
    int re, im;
    std::complex<double> model_prompt;
    bool ends_half_symbol;
    double error_rtl;    // carrier phase error, radians
    double error_model;
    double frequency;    // true Doppler at the NCO, Hz
  };

  Sample next(double rtl_doppler, double model_doppler) {
    const double t = static_cast<double>(index_) / kSampleRate;
    const double doppler = s_.offset_hz + s_.rate_hz_s * t;

    // Data and Manchester halves
    const int64_t half = static_cast<int64_t>(std::floor(half_position_));
    if (half != half_index_) {
      half_index_ = half;
      if (((half % 2) + 2) % 2 == 0) {
        data_value_ = s_.fill ? 1 : (data_.bit() ? -1 : 1);
        symbol_data_.push_back(data_value_);
        symbol_start_.push_back(index_);
      }
    }
    const int manchester = (((half % 2) + 2) % 2 == 0) ? data_value_ : -data_value_;
    const double chip = chip_waveform(doppler);

    const double true_cycles = s_.phase_cycles + s_.offset_hz * t + 0.5 * s_.rate_hz_s * t * t +
                               step_cycles_;
    const double error_rtl = 2.0 * kPi * (true_cycles - rtl_cycles_);
    const double error_model = 2.0 * kPi * (true_cycles - model_cycles_);
    const double noise_re = s_.noise_scale * kNoiseRms * noise_.normal();
    const double noise_im = s_.noise_scale * kNoiseRms * noise_.normal();
    const double level = amplitude_ * level_scale_ * chip * manchester;
    const auto quantize = [](double value) {
      return static_cast<int>(std::max(-2048L, std::min(2047L, std::lround(value))));
    };

    Sample out;
    std::complex<double> model_sample;
    if (front_end_) {
      const FrontEnd::Output front =
          front_end_->next(static_cast<int32_t>(rtl_doppler),
                           static_cast<int32_t>(std::lround(model_doppler)));
      out.re = front.re;
      out.im = front.im;
      model_sample = front.model;
      out.error_rtl = front.error_rtl;
      out.error_model = front.error_model;
    } else {
      out.re = quantize(level * std::cos(error_rtl) + noise_re);
      out.im = quantize(level * std::sin(error_rtl) + noise_im);
      model_sample =
          level * std::polar(1.0, error_model) + std::complex<double>(noise_re, noise_im);
      out.error_rtl = error_rtl;
      out.error_model = error_model;
    }
    out.model_prompt = model_sample * (chip * kPromptScale);
    chip_power_ += chip * chip;
    out.frequency = doppler;

    // Code and symbol clocks carry the Doppler of the carrier
    const double compression = 1.0 + doppler / s_.rf_hz;
    code_position_ += chip_step_ * compression;
    const double next_half = half_position_ + half_step_ * compression;
    out.ends_half_symbol = std::floor(next_half) != std::floor(half_position_);
    half_position_ = next_half;
    if (code_position_ >= static_cast<double>(code_.size())) code_position_ -= code_.size();

    // Each NCO integrates its Doppler word after the front-end delay
    rtl_delay_.push_back(rtl_doppler);
    rtl_cycles_ += rtl_delay_.front() * kSlot / 4294967296.0;
    rtl_delay_.pop_front();
    model_delay_.push_back(model_doppler);
    model_cycles_ += model_delay_.front() * kSlot / 4294967296.0;
    model_delay_.pop_front();
    ++index_;
    return out;
  }

  // Band-limited chip value at the current code position, +-1 far from an edge
  double chip_waveform(double doppler) const {
    const int64_t size = static_cast<int64_t>(code_.size());
    const int64_t index = static_cast<int64_t>(std::floor(code_position_));
    const auto value = [&](int64_t k) { return code_[static_cast<size_t>(((k % size) + size) % size)] ? -1.0 : 1.0; };
    const double adc_per_chip = kClock / (chip_rate_ * (1.0 + doppler / s_.rf_hz));
    const double since_start = (code_position_ - index) * adc_per_chip;
    const double to_end = (index + 1 - code_position_) * adc_per_chip;
    const double current = value(index);
    return current + (value(index - 1) - current) * (1.0 - step_at(since_start)) +
           (value(index + 1) - current) * (1.0 - step_at(to_end));
  }

  // Step response at an offset in ADC samples after the edge
  double step_at(double offset) const {
    const double position = offset + 90.0;
    if (position <= 0.0) return 0.0;
    if (position >= static_cast<double>(step_response_.size() - 1)) return 1.0;
    const size_t low = static_cast<size_t>(position);
    const double fraction = position - low;
    return step_response_[low] + fraction * (step_response_[low + 1] - step_response_[low]);
  }

  void add_phase_step(double radians) { step_cycles_ += radians / (2.0 * kPi); }
  void set_level_db(double db) { level_scale_ = std::pow(10.0, db / 20.0); }

  // From now on the RTL and the model take their samples from the bit-true front ends. The ADC
  // signal is placed so that the centre of the chain response of each output sample sees the
  // code, half-symbol and Doppler that this source gives that sample.
  void use_front_end(uint64_t seed, uint32_t if_word) {
    apd::SignalConfig config;
    config.sample_rate = kClock;
    config.rf_frequency = s_.rf_hz;
    config.chip_rate = chip_rate_;
    config.symbol_rate = symbol_rate_;
    config.doppler_rate = s_.rate_hz_s;
    config.carrier_phase = 2.0 * kPi * s_.phase_cycles;
    config.cn0_dbhz = s_.cn0_db;
    config.noise_rms = kNoiseRms;
    config.data_mode = s_.fill ? apd::DataMode::fill : apd::DataMode::random;

    const double start = (kSlot * kPrerollSamples + 15.0 - 90.0) / kClock;
    config.doppler = s_.offset_hz - s_.rate_hz_s * start;
    const double stretched =
        start + (config.doppler * start + 0.5 * config.doppler_rate * start * start) / s_.rf_hz;
    const double period = static_cast<double>(code_.size());
    config.code_offset = code_position_ - chip_rate_ * stretched;
    config.code_offset -= period * std::floor(config.code_offset / period);
    config.symbol_offset = 0.5 * half_position_ - symbol_rate_ * stretched;
    config.symbol_offset -= std::floor(config.symbol_offset);

    // The AGC settles on the preroll, as it does in AGC_SETTLE
    front_end_ = std::make_unique<FrontEnd>(config, code_, seed, if_word);
    while (front_end_->outputs() < kPrerollSamples) front_end_->next(0, 0);
  }
  bool front_end() const { return front_end_ != nullptr; }
  unsigned vga() const { return front_end_ ? front_end_->vga() : 0; }

  double chip_rate() const { return chip_rate_; }
  const std::vector<uint8_t> &code() const { return code_; }
  double chip_power() const { return index_ ? chip_power_ / static_cast<double>(index_) : 1.0; }
  double rtl_cycles() const { return rtl_cycles_; }
  double code_position() const { return code_position_; }
  double code_period() const { return static_cast<double>(code_.size()); }
  double model_cycles() const { return model_cycles_; }
  double symbol_rate() const { return symbol_rate_; }
  double amplitude() const { return amplitude_; }
  const std::vector<int> &symbol_data() const { return symbol_data_; }
  const std::vector<uint64_t> &symbol_start() const { return symbol_start_; }

 private:
  const Scenario &s_;
  apd::Rng noise_;
  apd::Rng data_;
  double amplitude_;
  std::vector<uint8_t> code_;
  std::vector<double> step_response_;
  double chip_step_ = 0.0, half_step_ = 0.0;
  double chip_rate_ = 0.0, symbol_rate_ = 0.0;
  double code_position_ = 0.0;
  double half_position_ = 0.0;
  int64_t half_index_ = INT64_MIN;
  int data_value_ = 1;
  std::vector<int> symbol_data_;
  std::vector<uint64_t> symbol_start_;
  double step_cycles_ = 0.0;
  double level_scale_ = 1.0;
  double chip_power_ = 0.0;
  double rtl_cycles_ = 0.0, model_cycles_ = 0.0;
  std::deque<double> rtl_delay_, model_delay_;
  uint64_t index_ = 0;
  std::unique_ptr<FrontEnd> front_end_;
};

// Running sums of the doubled phase error
struct JitterMeter {
  double sum = 0.0, square = 0.0;
  uint64_t count = 0;
  void add(double error) {
    const double doubled = wrap_pi(2.0 * error);
    sum += doubled;
    square += doubled * doubled;
    ++count;
  }
  double rms() const { return count ? std::sqrt(square / count) : 0.0; }
  double mean() const { return count ? sum / count : 0.0; }
  double variance() const { return count ? square / count - mean() * mean() : 0.0; }
};

// Loop noise bandwidth from the phase variance against the injected C/N0, for a Costas loop
// with half-symbol arms: var(phi) = BL / (C/N0) x (1 + 1 / (2 C/N0 Th))
double bandwidth_from_variance(double variance_2phi, double cn0_db, double half_symbol) {
  const double cn0 = std::pow(10.0, cn0_db / 10.0);
  return variance_2phi / 4.0 * cn0 / (1.0 + 1.0 / (2.0 * cn0 * half_symbol));
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  apd::Plusargs args(argc, argv);
  apd::Report &report = apd::Report::get();
  Scenario s = read_scenario(args);
  if (args.has("handover_case") && !apd::handover_start(args, s.bin_error, s.code_start)) {
    return report.finish();
  }
  const uint64_t seed = static_cast<uint64_t>(args.integer("seed", 1));

  // SETTINGS
  Fields fields = reset_fields();
  for (const std::string &path : split_list(args.text("settings", ""))) {
    if (!load_settings(path, fields)) return report.finish();
  }
  if (args.has("open_loop")) {
    for (const char *name : {"cr_pull_k1", "cr_pull_k2", "cr_track_k1", "cr_track_k2", "cr_track_k3"}) {
      fields[name] = 0;
    }
  }
  const apd::RxFloatConfig model_settings = model_config(fields);

  auto top = std::make_unique<Vapd_tb_track>(context.get());
  pack(top->codegen_cfg, kCodegenFields, fields);
  pack(top->dll_cfg, kDllFields, fields);
  pack(top->carrier_cfg, kCarrierFields, fields);
  pack(top->symsync_cfg, kSymsyncFields, fields);

  Source source(s, fields, seed);
  if (args.has("front_end")) {
    if (!CHECK(s.noise_scale == 1.0, "+noise_scale needs the baseband source")) return report.finish();
    source.use_front_end(seed, APD_FE_IF_WORD_RESET);
    report.note("bit-true front end from the ADC, VGA word %u after the preroll", source.vga());
  }
  apd::RxFloat model(model_settings);
  std::unique_ptr<apd::HoldinMonitor> holdin;
  if (args.has("holdin")) {
    holdin = std::make_unique<apd::HoldinMonitor>(apd::holdin_settings(args), source.code());
  }
  const double half_symbol = 1.0 / (2.0 * source.symbol_rate());
  const double bin_chips = source.chip_rate() * s.offset_hz / s.rf_hz + s.bin_error;
  const int64_t start_rate = std::llround(2.0 * bin_chips / kSampleRate * std::ldexp(1.0, 48));
  // With +handover the start rate comes as the closed rate of acquisition, loaded into the code
  // loop in the last cycle of PN_VERIFY, and the bin is zero
  const bool handover = args.has("handover");
  top->bin = handover ? 0 : start_rate & ((int64_t{1} << 36) - 1);
  top->handover_valid = 0;
  top->handover_rate = start_rate & ((int64_t{1} << 36) - 1);
  report.note("case %s: %.1f dB-Hz, offset %.1f Hz, rate %.1f Hz/s, %.0f sym/s, %.0f chip/s, seed %llu",
              s.name.c_str(), s.cn0_db, s.offset_hz, s.rate_hz_s, source.symbol_rate(),
              source.chip_rate(), static_cast<unsigned long long>(seed));
  report.note("carrier: sweep %.0f to %.0f Hz, step %llu, prelock %llu/%llu, verify %llu/%llu, settle %llu",
              model_settings.sweep_low * kDopplerLsb, model_settings.sweep_high * kDopplerLsb,
              static_cast<unsigned long long>(fields["cr_sweep_step"]),
              static_cast<unsigned long long>(fields["cr_prelock_len"]),
              static_cast<unsigned long long>(fields["cr_prelock_frac"]),
              static_cast<unsigned long long>(fields["cr_verify_len"]),
              static_cast<unsigned long long>(fields["cr_lock_frac"]),
              static_cast<unsigned long long>(fields["cr_settle_len"]));

  // RESET
  top->rst_n = 0;
  top->bb_valid = 0;
  top->ctrl_state = kCodePullin;
  top->ctrl_entry = 0;
  top->ctrl_dttl_restart = 0;
  top->ctrl_locks_held = 0;
  for (int cycle = 0; cycle < 4; ++cycle) {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
  }
  top->rst_n = 1;

  const uint64_t total_samples = static_cast<uint64_t>(s.duration_s * kSampleRate);
  apd::Watchdog watchdog(total_samples * kSlot);
  apd::SpeedMeter speed;

  int state = handover ? kPnVerify : kCodePullin;
  double signal_hz = 0.0;
  bool entry = true;
  uint64_t cycle = 0;
  uint64_t pullin_hsyms = 0;
  double sweep_time = -1.0, prelock_time = -1.0, lock_time = -1.0, settled_time = -1.0;
  double model_settled_time = -1.0;
  bool last_prelock = false, last_lock = false;
  int prelocks = 0, verify_failures = 0, lock_losses = 0;
  int falselocks = 0;
  bool measuring_done = false;
  double measure_start = -1.0;
  JitterMeter rtl_jitter, model_jitter;
  double frequency_error_sum = 0.0;
  uint64_t frequency_count = 0;
  double sweep_peak_hz = 0.0, sweep_trough_hz = 0.0;
  std::vector<double> prelock_hz;

  // Phase steps and their transients
  std::vector<double> step_times;
  size_t next_step = 0;
  std::vector<JitterMeter> step_rtl(s.step_deg.size()), step_model(s.step_deg.size());
  std::vector<JitterMeter> tail_rtl(s.step_deg.size());
  bool lock_lost_in_steps = false;
  struct NcoPoint {
    double time, rtl, model;
  };
  std::vector<NcoPoint> nco_trace;
  double code_error_sum = 0.0, code_error_worst = 0.0;
  uint64_t code_error_count = 0;
  int last_block = 0;
  double max_code_error = 0.0;
  double start_code_error = 0.0;

  // Level step and the arm gain after it, one point per millisecond
  double level_step_time = -1.0;
  struct GainPoint {
    double time, gain, model;
  };
  std::vector<GainPoint> gain_trace;

  // Soft symbols
  struct Soft {
    uint64_t sample;
    int value;
  };
  std::vector<Soft> soft;
  double data_valid_time = -1.0;

  for (uint64_t sample_index = 0; sample_index < total_samples; ++sample_index) {
    const double now = static_cast<double>(sample_index) / kSampleRate;
    const int32_t doppler = static_cast<int32_t>(top->doppler);

    if (next_step < step_times.size() && now >= step_times[next_step]) {
      source.add_phase_step(s.step_deg[next_step] * kPi / 180.0);
      report.note("%.4f s: carrier phase step of %.1f deg", now, s.step_deg[next_step]);
      ++next_step;
    }
    if (s.level_step_db != 0.0 && level_step_time < 0.0 && settled_time >= 0.0 &&
        now >= settled_time + s.level_step_after) {
      source.set_level_db(s.level_step_db);
      level_step_time = now;
      report.note("%.4f s: signal level stepped by %.1f dB, arm gain %.4f", now, s.level_step_db,
                  top->carrier_arm_gain / 4096.0);
    }
    if (level_step_time >= 0.0 && sample_index % 20833 == 0) {
      gain_trace.push_back({now - level_step_time, top->carrier_arm_gain / 4096.0, model.gain()});
    }
    const double code_position_before = source.code_position();
    const Source::Sample sample = source.next(doppler, model.doppler());
    signal_hz = sample.frequency;
    model.add(sample.model_prompt, sample.ends_half_symbol);
    if (holdin) holdin->baseband(sample.re, sample.im, code_position_before);

    for (int slot_cycle = 0; slot_cycle < kSlot; ++slot_cycle) {
      top->bb_valid = slot_cycle == 0;
      top->bb_re = sample.re & 0xfff;
      top->bb_im = sample.im & 0xfff;
      top->ctrl_state = static_cast<uint8_t>(state);
      top->ctrl_entry = entry;
      top->ctrl_locks_held = state >= kCarrierTrack && last_lock;
      top->handover_valid = state == kPnVerify && slot_cycle == kSlot - 1;
      entry = false;
      top->clk = 0;
      top->eval();
      context->timeInc(1);
      top->clk = 1;
      top->eval();
      context->timeInc(1);
      ++cycle;

      if (top->hsym_valid && state == kCodePullin) ++pullin_hsyms;
      if (holdin && top->prompt_valid) {
        holdin->prompt(static_cast<int16_t>(top->prompt_re), static_cast<int16_t>(top->prompt_im), now);
      }
      if (top->code_valid) {
        double error = 0.5 * top->code_phase + 0.25 - code_position_before;
        error -= source.code_period() * std::round(error / source.code_period());
        code_error_sum += error;
        ++code_error_count;
        code_error_worst = std::max(code_error_worst, std::fabs(error));
      }
      if (top->symbol_valid) soft.push_back({sample_index, static_cast<int>(static_cast<int8_t>(top->symbol_value << 2) >> 2)});

      // Receive sequence of the supervisor, carrier part
      const bool prelock = top->carrier_prelock;
      const bool lock = top->carrier_lock;
      const bool settled = top->carrier_settled;
      const double nco_hz = static_cast<int32_t>(top->doppler) * kDopplerLsb;
      if (state == kCarrierSweep && !prelock) {
        sweep_peak_hz = std::max(sweep_peak_hz, nco_hz);
        sweep_trough_hz = std::min(sweep_trough_hz, nco_hz);
      }
      if (prelock && !last_prelock) {
        ++prelocks;
        prelock_hz.push_back(nco_hz);
        if (prelock_time < 0.0) prelock_time = now;
      }
      if (!prelock && last_prelock && !lock && !last_lock) ++verify_failures;
      if (lock && !last_lock && lock_time < 0.0) lock_time = now;
      if (!lock && last_lock) {
        ++lock_losses;
        if (!step_times.empty()) lock_lost_in_steps = true;
      }
      last_prelock = prelock;
      last_lock = lock;
      falselocks = top->carrier_falselock_count;

      int next_state = state;
      if (top->handover_valid) next_state = kCodePullin;
      const bool pullin_done = !s.wait_settled || (top->timing_settled && top->code_settled);
      if (state == kCodePullin && pullin_hsyms >= static_cast<uint64_t>(s.pullin_hsyms) && pullin_done) {
        next_state = kCarrierSweep;
        sweep_time = now;
        model.start_sweep();
      } else if (state == kCarrierSweep && prelock) {
        next_state = kCarrierVerify;
      } else if (state == kCarrierVerify && lock) {
        next_state = kCarrierTrack;
      } else if (state == kCarrierVerify && !prelock) {
        next_state = kCarrierSweep;
      } else if (state >= kCarrierTrack && !lock) {
        next_state = kCarrierSweep;
      } else if (state == kCarrierTrack && settled && s.symbols > 0) {
        next_state = kSymbolSync;
      } else if (state == kSymbolSync && top->symbol_lock && top->symbol_resolved) {
        next_state = kDataValid;
        data_valid_time = now;
      } else if (state == kDataValid && !(top->symbol_lock && top->symbol_resolved)) {
        next_state = kSymbolSync;
      }
      if (state >= kCarrierTrack && settled && settled_time < 0.0) {
        settled_time = now;
        for (size_t step = 0; step < s.step_deg.size(); ++step) {
          step_times.push_back(now + s.step_after_s + step * s.step_spacing_s);
        }
      }
      if (next_state != state) {
        report.note("%.4f s: %s -> %s, NCO at %.1f Hz, signal at %.1f Hz", now, state_name(state),
                    state_name(next_state), nco_hz, sample.frequency);
        state = next_state;
        entry = true;
      }
    }
    if (model.settled() && model_settled_time < 0.0) model_settled_time = now;

    // Code error in 10 ms blocks, against the prompt half-chip centre
    if (static_cast<int>(now * 100.0) != last_block && code_error_count > 0) {
      if (args.has("trace")) {
        report.note("%.3f s: %s, code error mean %.3f chip, worst %.3f, NCO %.1f Hz, signal %.1f Hz, loop %.2f chip/s, aid %.2f chip/s, arm gain %.4f, model %.4f",
                    now, state_name(state), code_error_sum / code_error_count, code_error_worst,
                    doppler * kDopplerLsb, sample.frequency,
                    static_cast<double>(static_cast<int64_t>(top->code_loop << 28) >> 28) * kRateUnit,
                    static_cast<double>(static_cast<int64_t>(top->code_aid << 28) >> 28) * kRateUnit,
                    top->carrier_arm_gain / 4096.0, model.gain());
      }
      const double block_error = std::fabs(code_error_sum / code_error_count);
      if (now >= s.code_check_after) {
        max_code_error = std::max(max_code_error, block_error);
      } else {
        start_code_error = std::max(start_code_error, block_error);
      }
      code_error_sum = 0.0;
      code_error_count = 0;
      code_error_worst = 0.0;
      last_block = static_cast<int>(now * 100.0);
    }

    // Jitter of both receivers over the same window, once both have settled in track
    // A pull-in run is judged on the design alone, and the model jitter is then only printed
    const bool model_ready = model_settled_time >= 0.0 || s.name == "pullin";
    if (measure_start < 0.0 && settled_time >= 0.0 && model_ready && s.step_deg.empty()) {
      measure_start = std::max(settled_time, model_settled_time) + s.settle_extra_s;
    }
    if (measure_start >= 0.0 && now >= measure_start && now < measure_start + s.measure_s) {
      rtl_jitter.add(sample.error_rtl);
      model_jitter.add(sample.error_model);
      frequency_error_sum += doppler * kDopplerLsb - sample.frequency;
      ++frequency_count;
    }
    if (measure_start >= 0.0 && now >= measure_start + s.measure_s && s.symbols == 0) {
      measuring_done = true;
    }

    // Transients after each phase step, and the error in the second half of each interval
    for (size_t step = 0; step < step_times.size(); ++step) {
      const double since = now - step_times[step];
      if (since >= 0.0 && since < 0.5 * s.step_spacing_s) {
        step_rtl[step].add(sample.error_rtl);
        step_model[step].add(sample.error_model);
      } else if (since >= 0.5 * s.step_spacing_s && since < s.step_spacing_s) {
        tail_rtl[step].add(sample.error_rtl);
      }
    }
    if (!step_times.empty() && sample_index % kTraceSpacing == 0 && now >= step_times.front() - s.step_spacing_s) {
      nco_trace.push_back({now, source.rtl_cycles(), source.model_cycles()});
    }
    if (!step_times.empty() && now >= step_times.back() + s.step_spacing_s) measuring_done = true;
    if (s.symbols > 0 && static_cast<int>(soft.size()) >= s.symbols) measuring_done = true;
    if (measuring_done) break;
  }

  // SPEED AND SEQUENCE
  report.note("%llu cycles in %.1f s of processor time, %.0f cycles/s",
              static_cast<unsigned long long>(cycle), speed.cpu_seconds(), speed.cpu_rate(cycle));
  report.note("sweep %.4f s, prelock %.4f s, lock %.4f s, settled %.4f s, model settled %.4f s",
              sweep_time, prelock_time, lock_time, settled_time, model_settled_time);
  report.note("%d prelocks, %d failed verifications, %d lock losses, %d false locks rejected", prelocks,
              verify_failures, lock_losses, falselocks);
  report.note("coast rate %.3f chip/s against a code Doppler of %.3f chip/s, Doppler average %.1f Hz against %.1f Hz",
              static_cast<double>(static_cast<int64_t>(top->code_coast_rate << 28) >> 28) * kRateUnit,
              source.chip_rate() * signal_hz / s.rf_hz, static_cast<int32_t>(top->carrier_doppler_avg) * kDopplerLsb,
              signal_hz);
  if (!measuring_done && s.name != "beatnote") {
    report.fail("watchdog: run ended after %llu cycles before its measurement",
                static_cast<unsigned long long>(watchdog.limit()));
  }

  // LEVEL STEP
  if (s.level_step_db != 0.0) {
    CHECK(level_step_time >= 0.0 && gain_trace.size() > 20, "level step applied and the arm gain traced");
    if (gain_trace.size() > 20) {
      // Final gain from the last 100 ms, against the noise of the slow AGC; the loop gain follows its
      // square. The model's AGC on the same samples gives the expected ratio, which includes the
      // change of E[cos 2phi] with the C/N0.
      const size_t tail = std::min<size_t>(100, gain_trace.size() / 2);
      double final_gain = 0.0, final_model = 0.0;
      for (size_t n = gain_trace.size() - tail; n < gain_trace.size(); ++n) {
        final_gain += gain_trace[n].gain / tail;
        final_model += gain_trace[n].model / tail;
      }
      const double before = gain_trace.front().gain;
      const double model_ratio = final_model / gain_trace.front().model;
      // Recovered when the loop gain, averaged over 5 ms against the AGC noise, is back within 10 %
      double recovered = -1.0;
      for (size_t n = 4; n < gain_trace.size() && recovered < 0.0; ++n) {
        double mean = 0.0;
        for (size_t m = n - 4; m <= n; ++m) mean += std::pow(gain_trace[m].gain / final_gain, 2.0) / 5.0;
        if (mean >= 0.9) recovered = gain_trace[n].time;
      }
      std::string profile;
      for (size_t n = 0; n < gain_trace.size() && n <= 40; n += 5) {
        char item[48];
        std::snprintf(item, sizeof item, " %.0f ms %.2f", gain_trace[n].time * 1e3,
                      std::pow(gain_trace[n].gain / final_gain, 2.0));
        profile += item;
      }
      report.note("arm gain %.4f before the step, %.4f over the last %zu ms (ratio %.3f, model %.3f, level %.3f)",
                  before, final_gain, tail, final_gain / before, model_ratio, std::pow(10.0, -s.level_step_db / 20.0));
      report.note("loop gain against its final value:%s", profile.c_str());
      report.note("loop gain within 10 %% of its final value %.1f ms after the step (5 ms mean)", recovered * 1e3);
      CHECK(recovered >= 0.0 && recovered <= s.recover_max,
            "loop gain recovered within %.0f ms of the level step (%.1f ms)", s.recover_max * 1e3, recovered * 1e3);
      CHECK(std::fabs(final_gain / before / model_ratio - 1.0) < 0.1,
            "arm gain ratio across the step within 10 %% of the model's (%.3f against %.3f)", final_gain / before,
            model_ratio);
    }
  }

  // CHECKS
  if (holdin) holdin->report_and_check(static_cast<double>(cycle) / kClock);
  if (s.name == "jitter" || s.name == "pullin") {
    CHECK(settled_time >= 0.0, "carrier tracking settled");
    CHECK(rtl_jitter.count > 0, "jitter measured over %.3f s", rtl_jitter.count / kSampleRate);
    CHECK(lock_losses == 0, "lock held (%d losses)", lock_losses);
    if (rtl_jitter.count > 0) {
      const double rtl_rms = degrees(rtl_jitter.rms());
      const double model_rms = degrees(model_jitter.rms());
      // The band limit takes part of the signal power before the loop sees it
      const double effective_cn0 = s.cn0_db + 10.0 * std::log10(source.chip_power());
      const double rtl_bl = bandwidth_from_variance(rtl_jitter.variance(), effective_cn0, half_symbol);
      const double model_bl = bandwidth_from_variance(model_jitter.variance(), effective_cn0, half_symbol);
      report.note("2phi jitter: RTL %.2f deg rms (mean %.2f), model %.2f deg rms (mean %.2f), ratio %.3f",
                  rtl_rms, degrees(rtl_jitter.mean()), model_rms, degrees(model_jitter.mean()),
                  rtl_rms / model_rms);
      report.note("closed-loop BL from the phase variance at %.2f dB-Hz after the band limit: RTL %.0f Hz, model %.0f Hz",
                  effective_cn0, rtl_bl, model_bl);
      report.note("NCO frequency error %.2f Hz, arm gain RTL %.4f model %.4f",
                  frequency_error_sum / frequency_count, top->carrier_arm_gain / 4096.0, model.gain());
      CHECK(rtl_rms <= s.jitter_max_deg, "2phi jitter %.2f deg rms within %.1f deg", rtl_rms,
            s.jitter_max_deg);
      if (s.name == "jitter") {
        CHECK(std::fabs(rtl_rms / model_rms - 1.0) <= s.model_tol,
              "2phi jitter within %.0f%% of the double-precision model (%.2f against %.2f deg)",
              100.0 * s.model_tol, rtl_rms, model_rms);
      }
    }
  }
  if (s.name == "pullin") {
    CHECK(sweep_peak_hz > 0.0 || sweep_trough_hz < 0.0, "sweep ran, %.0f to %.0f Hz", sweep_trough_hz,
          sweep_peak_hz);
    if (args.has("reach_up")) {
      CHECK(sweep_peak_hz >= args.number("reach_up", 0.0), "sweep reached %.0f Hz going up (%.0f required)",
            sweep_peak_hz, args.number("reach_up", 0.0));
    }
    if (args.has("reach_down")) {
      CHECK(sweep_trough_hz <= args.number("reach_down", 0.0),
            "sweep reached %.0f Hz going down (%.0f required)", sweep_trough_hz,
            args.number("reach_down", 0.0));
    }
    if (s.code_check_after > 0.0) {
      report.note("worst 10 ms code error mean before %.3f s: %.3f chip", s.code_check_after,
                  start_code_error);
    }
    CHECK(max_code_error < 0.2, "code error within 0.2 chip in every 10 ms block (worst mean %.3f chip)",
          max_code_error);
    const double final_error = frequency_count ? frequency_error_sum / frequency_count : 1e9;
    CHECK(std::fabs(final_error) < args.number("frequency_tol", 20.0),
          "NCO frequency within %.1f Hz of the signal (%.2f Hz)", args.number("frequency_tol", 20.0),
          final_error);
  }
  if (s.name == "beatnote") {
    CHECK(prelocks >= 1, "the sweep crossed the short threshold (%d prelocks)", prelocks);
    int near = 0;
    for (double hz : prelock_hz) {
      if (std::fabs(hz - s.offset_hz) < 600.0) ++near;
    }
    CHECK(near >= 1, "%d of %d prelocks stopped within 600 Hz of the beat note", near, prelocks);
    CHECK(lock_time < 0.0, "beat note never verified");
    const int pending = state == kCarrierVerify ? 1 : 0;
    CHECK(verify_failures >= 1 && verify_failures + pending == prelocks,
          "every finished verification failed (%d failed, %d prelocks, %d still verifying)",
          verify_failures, prelocks, pending);
    CHECK(state != kCarrierVerify || prelocks >= 2, "sweep resumed after the failed verification");
  }
  if (s.name == "steps" && args.has("bl_check") && !nco_trace.empty()) {
    // Noise bandwidth from the step response, BL = sum((dtheta_k / step)^2) / (2 dt), with the NCO
    // phase taken every dt and its increments against their mean over the interval before the step.
    // A fixed dt keeps the 48 and 49 sample half-symbols out of the increments.
    std::vector<double> rtl_bl, model_bl;
    for (size_t step = 0; step < step_times.size(); ++step) {
      const double start = step_times[step];
      const double before = start - 0.5 * s.step_spacing_s;
      const double end = start + 0.5 * s.step_spacing_s;
      double rtl_base = 0.0, model_base = 0.0;
      int base_count = 0;
      double rtl_sum = 0.0, model_sum = 0.0;
      const double radians = s.step_deg[step] * kPi / 180.0;
      for (size_t k = 1; k < nco_trace.size(); ++k) {
        const double rtl_delta = 2.0 * kPi * (nco_trace[k].rtl - nco_trace[k - 1].rtl);
        const double model_delta = 2.0 * kPi * (nco_trace[k].model - nco_trace[k - 1].model);
        if (nco_trace[k].time >= before && nco_trace[k].time < start) {
          rtl_base += rtl_delta;
          model_base += model_delta;
          ++base_count;
        }
      }
      if (base_count == 0) continue;
      rtl_base /= base_count;
      model_base /= base_count;
      // The same sum over the interval before the step is the noise floor, which is subtracted
      for (size_t k = 1; k < nco_trace.size(); ++k) {
        const bool after = nco_trace[k].time >= start && nco_trace[k].time < end;
        const bool floor = nco_trace[k].time >= before && nco_trace[k].time < start;
        if (!after && !floor) continue;
        const double rtl_delta = 2.0 * kPi * (nco_trace[k].rtl - nco_trace[k - 1].rtl) - rtl_base;
        const double model_delta = 2.0 * kPi * (nco_trace[k].model - nco_trace[k - 1].model) - model_base;
        const double sign = after ? 1.0 : -1.0;
        rtl_sum += sign * rtl_delta * rtl_delta / (radians * radians);
        model_sum += sign * model_delta * model_delta / (radians * radians);
      }
      const double interval = kTraceSpacing / kSampleRate;
      rtl_bl.push_back(rtl_sum / (2.0 * interval));
      model_bl.push_back(model_sum / (2.0 * interval));
    }
    double rtl_mean = 0.0, model_mean = 0.0;
    for (size_t k = 0; k < rtl_bl.size(); ++k) {
      rtl_mean += rtl_bl[k] / rtl_bl.size();
      model_mean += model_bl[k] / model_bl.size();
    }
    report.note("closed-loop BL from the step response over %zu steps: RTL %.0f Hz, model %.0f Hz",
                rtl_bl.size(), rtl_mean, model_mean);
    {
      CHECK(rtl_bl.size() == step_times.size(), "BL measured at every step");
      CHECK(std::fabs(rtl_mean / model_mean - 1.0) <= s.bl_tol,
            "step-response BL within %.0f%% of the model (%.0f against %.0f Hz)", 100.0 * s.bl_tol,
            rtl_mean, model_mean);
    }
  }
  if (s.name == "steps") {
    CHECK(step_times.size() == s.step_deg.size() && next_step == s.step_deg.size(),
          "%zu phase steps applied in track", next_step);
    CHECK(!lock_lost_in_steps, "carrier lock held through the phase steps");
    for (size_t step = 0; step < step_times.size(); ++step) {
      const double rtl = degrees(step_rtl[step].rms());
      const double reference = degrees(step_model[step].rms());
      report.note("step %zu (%.1f deg): transient 2phi %.2f deg rms, model %.2f, settled mean %.2f deg",
                  step, s.step_deg[step], rtl, reference, degrees(tail_rtl[step].mean()));
      if (!args.has("bl_check")) {
        CHECK(std::fabs(rtl / reference - 1.0) <= s.transient_tol,
              "step %zu transient within %.0f%% of the model (%.2f against %.2f deg)", step,
              100.0 * s.transient_tol, rtl, reference);
      }
      CHECK(std::fabs(degrees(tail_rtl[step].mean())) < args.number("mean_max", 5.0),
            "step %zu: mean 2phi %.2f deg after %.1f ms", step, degrees(tail_rtl[step].mean()),
            500.0 * s.step_spacing_s);
    }
  }
  if (s.name == "symbols") {
    CHECK(data_valid_time >= 0.0, "DATA_VALID reached at %.4f s", data_valid_time);
    CHECK(static_cast<int>(soft.size()) >= s.symbols, "%zu soft symbols delivered", soft.size());
    // Align by the symbol whose second half ended last, allowing for the Costas sign
    const std::vector<uint64_t> &starts = source.symbol_start();
    const std::vector<int> &data = source.symbol_data();
    int best_errors = INT32_MAX;
    int best_lag = 0, best_sign = 1;
    for (int lag = -3; lag <= 1; ++lag) {
      for (int sign : {1, -1}) {
        int errors = 0;
        for (const Soft &symbol : soft) {
          // A symbol leaves just after its second half ends, so look a half-symbol back
          const uint64_t probe = symbol.sample > 24 ? symbol.sample - 24 : 0;
          const auto after = std::upper_bound(starts.begin(), starts.end(), probe);
          const int64_t index = (after - starts.begin()) - 1 + lag;
          if (index < 0 || index >= static_cast<int64_t>(data.size())) {
            ++errors;
            continue;
          }
          if ((symbol.value > 0 ? 1 : -1) != sign * data[static_cast<size_t>(index)]) ++errors;
        }
        if (errors < best_errors) {
          best_errors = errors;
          best_lag = lag;
          best_sign = sign;
        }
      }
    }
    const double es_n0 = std::pow(10.0, s.cn0_db / 10.0) / source.symbol_rate();
    const double degraded = es_n0 * std::pow(10.0, -args.number("loss_db", 1.0) / 10.0);
    const double probability = 0.5 * std::erfc(std::sqrt(degraded));
    const double expected = probability * static_cast<double>(soft.size());
    const double limit = expected + 4.0 * std::sqrt(expected) + 2.0;
    report.note("symbols: %zu delivered, %d errors at lag %d sign %d, limit %.1f (ideal BPSK %.1f dB down)",
                soft.size(), best_errors, best_lag, best_sign, limit, args.number("loss_db", 1.0));
    CHECK(best_errors <= limit, "%d symbol errors within %.1f", best_errors, limit);
  }

  top->final();
  return report.finish();
}
