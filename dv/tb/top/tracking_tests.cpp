#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>

#include "chain_driver.h"
#include "expect.h"
#include "pn_code.h"
#include "registers.h"
#include "rx_receiver.h"
#include "symbols.h"
#include "top_bench.h"
#include "top_tests.h"

namespace apd {

namespace {

constexpr double kLossLimitDb = 0.3;         // symbol-error target of the specification
constexpr double kConfidence = 0.95;         // two-sided interval on the symbol error rate
constexpr double kPairedLimit = 2.576;       // one-sided 99.5 % against the model
constexpr size_t kAlignWindow = 2048;        // received symbols used to find the offset
constexpr size_t kSlipBlock = 2048;          // received symbols per slip check
constexpr int64_t kSlipSearch = 16;          // offsets tried around the first alignment
constexpr size_t kStallEvery = 2000;         // symbols between sink stalls
constexpr double kStallSymbols = 12.0;       // stall length, within the 16-entry FIFO
constexpr uint64_t kPollCycles = 2048;
constexpr unsigned kWholeBudget = 0xff;      // watch target that is never reached
constexpr unsigned kModelVgaWord = 134;      // settled VGA word on the harness noise

struct SpeedGuard {
  explicit SpeedGuard(const TopBench& bench) : bench(bench) {}
  ~SpeedGuard() { bench.print_speed(); }
  const TopBench& bench;
};

double milliseconds(TopBench& bench) {
  return bench.cycle() / bench.generator().config().sample_rate * 1e3;
}

// Es/N0 in dB at which ideal coherent BPSK has the given symbol error rate
double ideal_es_n0(double rate) {
  if (rate <= 0.0) return 30.0;
  if (rate >= 0.5) return -30.0;
  double low = -30.0, high = 30.0;
  for (int step = 0; step < 100; ++step) {
    const double middle = 0.5 * (low + high);
    if (bpsk_symbol_error(middle) > rate) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return 0.5 * (low + high);
}

// Two-sided normal quantile for a confidence level
double normal_quantile(double confidence) {
  double low = 0.0, high = 10.0;
  for (int step = 0; step < 100; ++step) {
    const double middle = 0.5 * (low + high);
    if (std::erfc(middle / std::sqrt(2.0)) > 1.0 - confidence) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return 0.5 * (low + high);
}

// Wilson score interval of a binomial proportion
void wilson_interval(size_t errors, size_t count, double confidence, double& low, double& high) {
  const double z = normal_quantile(confidence);
  const double n = static_cast<double>(count);
  const double p = static_cast<double>(errors) / n;
  const double centre = (p + z * z / (2.0 * n)) / (1.0 + z * z / n);
  const double half = z / (1.0 + z * z / n) * std::sqrt(p * (1.0 - p) / n + z * z / (4.0 * n * n));
  low = std::max(0.0, centre - half);
  high = std::min(1.0, centre + half);
}

struct LossFigure {
  double rate = 0.0;
  double loss = 0.0;  // dB of Es/N0 against ideal BPSK
  double loss_low = 0.0;
  double loss_high = 0.0;
};

LossFigure loss_of(size_t errors, size_t count, double es_n0, double confidence) {
  LossFigure figure;
  figure.rate = static_cast<double>(errors) / static_cast<double>(count);
  double rate_low = 0.0, rate_high = 0.0;
  wilson_interval(errors, count, confidence, rate_low, rate_high);
  figure.loss = es_n0 - ideal_es_n0(figure.rate);
  figure.loss_low = es_n0 - ideal_es_n0(rate_low);
  figure.loss_high = es_n0 - ideal_es_n0(rate_high);
  return figure;
}

// Best offset of received[first, first + window) against the sent symbols.
// At an Es/N0 near 0 dB a fifth of the decisions are wrong, so the match
// must reach 65 % while every other offset stays below 60 %, which random
// data exceeds at a window of 2048 only at five standard deviations.
Alignment align_noisy(const std::vector<uint8_t>& received, size_t first, size_t window,
                      const std::vector<uint8_t>& sent, int64_t low, int64_t high) {
  Alignment best = align_symbols(received, first, window, sent, low, high, window);
  size_t runner_up = 0;
  for (int64_t offset = low; offset <= high; ++offset) {
    if (offset == best.offset) continue;
    const int64_t start = static_cast<int64_t>(first) + offset;
    if (start < 0 || start + static_cast<int64_t>(window) > static_cast<int64_t>(sent.size())) {
      continue;
    }
    size_t same = 0;
    for (size_t index = 0; index < window; ++index) {
      same += received[first + index] == sent[start + index] ? 1 : 0;
    }
    runner_up = std::max(runner_up, std::max(same, window - same));
  }
  best.found = best.agree * 100 >= window * 65 && runner_up * 100 < window * 60;
  return best;
}

Alignment align_near(ChainDriver& chain, TopBench& bench, size_t first, size_t window,
                     int64_t low, int64_t high) {
  return align_noisy(chain.decisions(), first, window, bench.generator().symbols(), low, high);
}

// First entry into each state after the enable, and the number of entries
void report_state_times(const ChainDriver& chain, TopBench& bench, uint64_t enable_cycle) {
  const double rate = bench.generator().config().sample_rate;
  std::string text;
  for (unsigned state = APD_STATE_AGC_SETTLE; state <= APD_STATE_DATA_VALID; ++state) {
    double first = -1.0;
    unsigned entries = 0;
    for (const auto& change : chain.state_changes()) {
      if (change.second != state || change.first < enable_cycle) continue;
      if (first < 0.0) first = (change.first - enable_cycle) / rate * 1e3;
      ++entries;
    }
    char item[64];
    if (first < 0.0) {
      std::snprintf(item, sizeof item, " %s never,", state_name(state));
    } else {
      std::snprintf(item, sizeof item, " %s %.1f ms (%u),", state_name(state), first, entries);
    }
    text += item;
  }
  text.pop_back();
  Report::get().note("first entry after the enable (entries):%s", text.c_str());
}

void check_stream_protocol(TopBench& bench) {
  bench.axis().stall(true);
  bench.run(4);
  uint32_t count = 0, level = 0;
  for (int attempt = 0; attempt < 4; ++attempt) {
    count = bench.read(APD_SYMBOL_COUNT);
    level = APD_GET(bench.read(APD_FIFO_STATUS), APD_FIFO_STATUS_LEVEL);
    if (bench.read(APD_SYMBOL_COUNT) == count) break;
  }
  const size_t taken = bench.axis().beats().size();
  CHECK(count == taken + level, "SYMBOL_COUNT %u differs from %zu beats taken plus level %u", count,
        taken, level);
  bench.axis().stall(false);
  CHECK_EQ(bench.read(APD_OVERFLOW_COUNT), 0u, "OVERFLOW_COUNT");
  CHECK(bench.axis().valid_dropped() == 0 && bench.axis().data_changed() == 0,
        "stream protocol broken (%llu TVALID drops, %llu TDATA changes)",
        static_cast<unsigned long long>(bench.axis().valid_dropped()),
        static_cast<unsigned long long>(bench.axis().data_changed()));
}

// Lowest state and lock drops seen by the polls of watch_until
struct LockWatch {
  unsigned lowest_state = 0xff;
  bool pn_dropped = false;
  bool carrier_dropped = false;
  unsigned last_state = 0xff;
};

// Polls the state and the live levels until the budget is spent or the state
// reaches target
bool watch_until(TopBench& bench, ChainDriver& chain, LockWatch& watch, unsigned target,
                 uint64_t budget) {
  const uint64_t start = bench.cycle();
  while (bench.cycle() - start < budget) {
    const unsigned state = chain.state();
    const uint32_t events = bench.read(APD_RX_EVENTS);
    if (state != watch.last_state) {
      std::printf("cycle %10llu (%8.3f ms): %s, RX_EVENTS 0x%03x\n",
                  static_cast<unsigned long long>(bench.cycle()), milliseconds(bench),
                  state_name(state), events);
      std::fflush(stdout);
      watch.last_state = state;
    }
    watch.lowest_state = std::min(watch.lowest_state, state);
    watch.pn_dropped |= (events & APD_RX_EVENTS_PN_LOCK_MASK) == 0;
    watch.carrier_dropped |= (events & APD_RX_EVENTS_CARRIER_LOCK_MASK) == 0;
    if (state == target) return true;
    bench.run(kPollCycles);
  }
  return false;
}

// Takes count more beats while the state must stay DATA_VALID, and logs every
// change of the live unit levels
bool collect_watched(TopBench& bench, ChainDriver& chain, size_t count, uint64_t budget,
                     uint32_t& events, const char* label) {
  const uint64_t start = bench.cycle();
  const size_t target = chain.decisions().size() + count;
  while (chain.decisions().size() < target) {
    if (bench.cycle() - start >= budget) {
      Report::get().fail("%s: only %zu of %zu soft symbols arrived within %llu cycles", label,
                         chain.decisions().size() + count - target, count,
                         static_cast<unsigned long long>(budget));
      return false;
    }
    bench.run(kPollCycles);
    const unsigned state = chain.state();
    const uint32_t now = bench.read(APD_RX_EVENTS);
    if (now != events) {
      std::printf("cycle %10llu (%8.3f ms): RX_EVENTS 0x%03x in %s\n",
                  static_cast<unsigned long long>(bench.cycle()), milliseconds(bench), now,
                  state_name(state));
      std::fflush(stdout);
      events = now;
    }
    if (state != APD_STATE_DATA_VALID) {
      Report::get().fail("%s: receive state left DATA_VALID for %s at %.3f ms", label,
                         state_name(state), milliseconds(bench));
      chain.print_status();
      return false;
    }
  }
  return true;
}

// Code rate offset of the code generator against the code Doppler of the stimulus
void report_code_rate(TopBench& bench, ChainDriver& chain, const char* label) {
  const SignalConfig& signal = bench.generator().config();
  const int readings = 16;
  double sum = 0.0;
  for (int reading = 0; reading < readings; ++reading) {
    bench.write(APD_CTRL, chain.control() | APD_CTRL_SNAPSHOT_MASK);
    const uint64_t low = bench.read(APD_CG_RATE_LO);
    const uint64_t high = APD_GET(bench.read(APD_CG_RATE_HI), APD_CG_RATE_HI_VALUE);
    int64_t word = static_cast<int64_t>((high << 32) | low);
    if (word & (int64_t{1} << 35)) word -= int64_t{1} << 36;
    sum += static_cast<double>(word);
    bench.run(499);
  }
  const double scale = baseband_rate(signal.sample_rate) / 2.0 / 281474976710656.0;
  const double measured = sum / readings * scale;
  const double expected = signal.chip_rate * bench.generator().doppler_now() / signal.rf_frequency;
  Report::get().note("%s: code rate offset %.2f chip/s, code Doppler of the stimulus %.2f chip/s",
                     label, measured, expected);
}

// DOUBLE-PRECISION RECEIVER ON THE SAME SAMPLES

// Registers the receiver model reads, so that the run can check them against the active set
const uint32_t kModelRegisters[] = {
    APD_FE_AGC,      APD_CG_CHIP_RATE_LO, APD_CG_CHIP_RATE_HI, APD_DLL_GAIN,
    APD_DLL_AID_RATIO, APD_CR_SWEEP_LOW,  APD_CR_SWEEP_HIGH,   APD_CR_SWEEP_STEP,
    APD_CR_PULL_K1,  APD_CR_PULL_K2,      APD_CR_TRACK_K1,     APD_CR_TRACK_K2,
    APD_CR_TRACK_K3, APD_CR_ARM,          APD_CR_COHERENT,     APD_CR_LOCK_LEN,
    APD_CR_LOCK_FRAC, APD_CR_SETTLE,      APD_SS_HSYM_RATE,    APD_SS_LOOP_GAIN,
    APD_SS_DTTL,     APD_SS_AMPLITUDE};

// Design words with the run-time fields of the measurement applied on top
std::map<uint32_t, uint32_t> measurement_words(const ChainDriver& chain, const CaseFile& fields) {
  std::map<uint32_t, uint32_t> words = chain.design_words();
  for (const ConfigField& field : config_fields()) {
    const std::string text = fields.text(field.name);
    if (text.empty()) continue;
    words[field.address] = field_put(words[field.address], field.mask,
                                     static_cast<uint64_t>(std::strtoll(text.c_str(), nullptr, 0)));
  }
  return words;
}

double carrier_gain(uint32_t word, uint32_t value_mask, uint32_t shift_mask) {
  const uint32_t value = word & value_mask;
  const int shift = static_cast<int>((word & shift_mask) >> __builtin_ctz(shift_mask));
  return static_cast<double>(value) * std::ldexp(1.0, -shift);
}

RxSettings model_settings(const std::map<uint32_t, uint32_t>& words, double sample_rate) {
  const auto word = [&words](uint32_t address) { return words.at(address); };
  const double baseband = sample_rate / 16.0;
  RxSettings s;
  const uint64_t chip_word =
      (static_cast<uint64_t>(APD_GET(word(APD_CG_CHIP_RATE_HI), APD_CG_CHIP_RATE_HI_CHIP_RATE_HI))
       << 32) |
      word(APD_CG_CHIP_RATE_LO);
  s.chip_rate = static_cast<double>(chip_word) * std::ldexp(1.0, -49) * baseband;
  s.half_symbol_rate = static_cast<double>(word(APD_SS_HSYM_RATE)) * std::ldexp(1.0, -32);
  s.aid_ratio =
      APD_GET(word(APD_DLL_AID_RATIO), APD_DLL_AID_RATIO_AID_RATIO) * std::ldexp(1.0, -29);
  s.dll_kp_shift = static_cast<int>(APD_GET(word(APD_DLL_GAIN), APD_DLL_GAIN_TRACK_KP_SHIFT));
  s.dll_ki_shift = static_cast<int>(APD_GET(word(APD_DLL_GAIN), APD_DLL_GAIN_TRACK_KI_SHIFT));
  const uint32_t loop_gain = word(APD_SS_LOOP_GAIN);
  s.dttl_kp_shift = static_cast<int>(APD_GET(loop_gain, APD_SS_LOOP_GAIN_DTTL_KP_SHIFT));
  s.dttl_ki_shift = static_cast<int>(APD_GET(loop_gain, APD_SS_LOOP_GAIN_DTTL_KI_SHIFT));
  s.dttl_window = static_cast<int>(APD_GET(word(APD_SS_DTTL), APD_SS_DTTL_DTTL_WINDOW));
  s.symsync_arm_shift = static_cast<int>(APD_GET(word(APD_SS_DTTL), APD_SS_DTTL_ARM_SHIFT));
  s.amp_ref = APD_GET(word(APD_SS_AMPLITUDE), APD_SS_AMPLITUDE_AMP_REF);
  s.amp_shift = static_cast<int>(APD_GET(word(APD_SS_AMPLITUDE), APD_SS_AMPLITUDE_AMP_SHIFT));
  s.agc_ref = APD_GET(word(APD_FE_AGC), APD_FE_AGC_AGC_REF);
  s.agc_shift = static_cast<int>(APD_GET(word(APD_FE_AGC), APD_FE_AGC_AGC_SHIFT));

  RxFloatConfig& c = s.carrier;
  c.sweep_low = static_cast<int32_t>(word(APD_CR_SWEEP_LOW));
  c.sweep_high = static_cast<int32_t>(word(APD_CR_SWEEP_HIGH));
  c.sweep_step = APD_GET(word(APD_CR_SWEEP_STEP), APD_CR_SWEEP_STEP_SWEEP_STEP) / 256.0;
  c.pull_g1 = carrier_gain(word(APD_CR_PULL_K1), APD_CR_PULL_K1_PULL_K1_MASK,
                           APD_CR_PULL_K1_PULL_K1_SHIFT_MASK);
  c.pull_g2 = carrier_gain(word(APD_CR_PULL_K2), APD_CR_PULL_K2_PULL_K2_MASK,
                           APD_CR_PULL_K2_PULL_K2_SHIFT_MASK);
  c.track_g1 = carrier_gain(word(APD_CR_TRACK_K1), APD_CR_TRACK_K1_TRACK_K1_MASK,
                            APD_CR_TRACK_K1_TRACK_K1_SHIFT_MASK);
  c.track_g2 = carrier_gain(word(APD_CR_TRACK_K2), APD_CR_TRACK_K2_TRACK_K2_MASK,
                            APD_CR_TRACK_K2_TRACK_K2_SHIFT_MASK);
  c.track_g3 = carrier_gain(word(APD_CR_TRACK_K3), APD_CR_TRACK_K3_TRACK_K3_MASK,
                            APD_CR_TRACK_K3_TRACK_K3_SHIFT_MASK);
  c.arm_shift = static_cast<int>(APD_GET(word(APD_CR_ARM), APD_CR_ARM_ARM_SHIFT));
  c.arm_ref = APD_GET(word(APD_CR_ARM), APD_CR_ARM_ARM_REF);
  c.coh_ref = APD_GET(word(APD_CR_COHERENT), APD_CR_COHERENT_COH_REF);
  const uint32_t coherent = word(APD_CR_COHERENT);
  c.agc_fast_shift = static_cast<int>(APD_GET(coherent, APD_CR_COHERENT_AGC_FAST_SHIFT));
  c.agc_slow_shift = static_cast<int>(APD_GET(coherent, APD_CR_COHERENT_AGC_SLOW_SHIFT));
  c.prelock_len = static_cast<int>(APD_GET(word(APD_CR_LOCK_LEN), APD_CR_LOCK_LEN_PRELOCK_LEN));
  c.verify_len = static_cast<int>(APD_GET(word(APD_CR_LOCK_LEN), APD_CR_LOCK_LEN_VERIFY_LEN));
  c.prelock_frac = APD_GET(word(APD_CR_LOCK_FRAC), APD_CR_LOCK_FRAC_PRELOCK_FRAC) / 256.0;
  c.lock_frac = APD_GET(word(APD_CR_LOCK_FRAC), APD_CR_LOCK_FRAC_LOCK_FRAC) / 256.0;
  c.settle_len = static_cast<int>(APD_GET(word(APD_CR_SETTLE), APD_CR_SETTLE_SETTLE_LEN));
  return s;
}

RxSignal model_signal(const TestSetup& setup) {
  const SignalConfig& config = setup.signal;
  RxSignal signal;
  signal.sample_rate = config.sample_rate;
  signal.if_frequency = config.if_frequency;
  signal.rf_frequency = config.rf_frequency;
  signal.chip_rate = config.chip_rate;
  signal.symbol_rate = config.symbol_rate;
  signal.doppler = config.doppler;
  signal.doppler_rate = config.doppler_rate;
  signal.carrier_phase = config.carrier_phase;
  signal.code_offset = config.code_offset;
  signal.symbol_offset = config.symbol_offset;
  signal.code = make_code(setup.code);
  return signal;
}

// One tracker per row of the loss split
void add_split(RxReceiver& receiver) {
  receiver.add_tracker({true, true, true, "every loop live"});
  receiver.add_tracker({false, true, true, "carrier phase true"});
  receiver.add_tracker({true, false, true, "code phase true"});
  receiver.add_tracker({true, true, false, "symbol timing true"});
  receiver.add_tracker({false, false, false, "every loop true"});
}

void feed_receiver(int sample, void* receiver) { static_cast<RxReceiver*>(receiver)->adc(sample); }

// Loss of each tracker over the sent symbols [first, last), printed as a table. Returns the
// figure of the first tracker, which has every loop live. The loss above the ideal receiver on
// the same samples is the paired figure, which takes most of the channel noise out.
LossFigure report_split(RxReceiver& receiver, const std::vector<uint8_t>& sent, size_t first,
                        size_t last, double es_n0, const LossFigure& ideal) {
  LossFigure live;
  std::printf("receiver model, sent symbols %zu to %zu:\n", first, last);
  std::printf("  %-20s %7s %8s %8s %17s %8s %9s %9s %9s\n", "loops", "errors", "SER", "loss dB",
              "95% interval dB", "vs ideal", "code rms", "timing", "2phi rms");
  for (RxTracker& tracker : receiver.trackers()) {
    size_t missing = 0;
    const size_t errors = tracker.errors(sent, first, last, missing);
    const LossFigure figure = loss_of(errors + missing, last - first, es_n0, kConfidence);
    std::printf("  %-20s %7zu %8.5f %8.3f %8.3f to %6.3f %8.3f %7.4f ch %6.3f sa %7.2f deg\n",
                tracker.loops().name.c_str(), errors + missing, figure.rate, figure.loss,
                figure.loss_low, figure.loss_high, figure.loss - ideal.loss,
                tracker.code_error_rms(), tracker.timing_error_rms(), tracker.carrier_error_rms());
    if (missing > 0 || tracker.carrier_lock_losses() > 0) {
      Report::get().note("model, %s: %zu symbols not decided, %llu carrier lock losses",
                         tracker.loops().name.c_str(), missing,
                         static_cast<unsigned long long>(tracker.carrier_lock_losses()));
    }
    if (&tracker == &receiver.trackers().front()) live = figure;
  }
  std::fflush(stdout);
  return live;
}

}  // namespace

void test_symbol_errors(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  chain.set_verbose(setup.verbose);
  bench.axis().set_ready_probability(setup.ready_probability);
  if (!CHECK(setup.measure_cn0 > 0.0 && setup.track_registers.ok(),
             "symbol-error run needs +measure_cn0 and +track_registers")) {
    return;
  }

  // RECEIVER MODEL ON THE SAME ADC SAMPLES
  const RxSignal signal = model_signal(setup);
  const std::map<uint32_t, uint32_t> model_words = measurement_words(chain, setup.track_registers);
  RxReceiver receiver(model_settings(model_words, setup.signal.sample_rate), signal);
  add_split(receiver);
  bench.generator().set_observer(&feed_receiver, &receiver);

  // BRING-UP
  bench.hardware_reset(20);
  bench.run(8);
  if (!bring_up(bench, chain, setup, setup.max_cycles)) return;

  report_code_rate(bench, chain, "in DATA_VALID");

  // CHANGE TO THE MEASUREMENT LEVEL
  if (!chain.apply_runtime(setup.track_registers)) return;
  bench.generator().set_cn0(setup.measure_cn0);
  receiver.start();
  Report::get().note("C/N0 set to %.1f dB-Hz at %.3f ms", setup.measure_cn0, milliseconds(bench));
  size_t model_mismatch = 0;
  for (uint32_t address : kModelRegisters) {
    const uint32_t active = bench.read(address + APD_ACTIVE_OFFSET);
    if (active != model_words.at(address)) {
      std::printf("active 0x%03x reads 0x%08x, the receiver model has 0x%08x\n",
                  address + APD_ACTIVE_OFFSET, active, model_words.at(address));
      ++model_mismatch;
    }
  }
  CHECK(model_mismatch == 0, "the receiver model runs on settings that differ from the active set");
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  const uint64_t settle_budget =
      static_cast<uint64_t>((setup.settle_symbols + 100) * symbol_cycles * 1.5);
  uint32_t events = bench.read(APD_RX_EVENTS);
  if (!collect_watched(bench, chain, setup.settle_symbols, settle_budget, events, "settling")) {
    return;
  }

  // COUNT WITH SINK STALLS
  const size_t first = chain.decisions().size();
  const size_t last = first + setup.symbols;
  unsigned deepest = 0;
  while (chain.decisions().size() < last) {
    const size_t chunk = std::min(kStallEvery, last - chain.decisions().size());
    const uint64_t budget = static_cast<uint64_t>((chunk + 100) * symbol_cycles * 1.5);
    if (!collect_watched(bench, chain, chunk, budget, events, "symbol count")) return;
    bench.axis().stall(true);
    bench.run(static_cast<uint64_t>(kStallSymbols * symbol_cycles));
    deepest = std::max(deepest, APD_GET(bench.read(APD_FIFO_STATUS), APD_FIFO_STATUS_LEVEL));
    bench.axis().stall(false);

    // Lock metrics show the carrier phase error and the DTTL lock at this level
    bench.write(APD_CTRL, chain.control() | APD_CTRL_SNAPSHOT_MASK);
    const uint32_t carrier_lock = bench.read(APD_CR_LOCK);
    const uint32_t symbol_gain = bench.read(APD_SS_GAIN);
    std::printf("  %.3f ms: carrier lock metric %.4f, symbol lock metric %d, gain 0x%04x\n",
                milliseconds(bench),
                static_cast<int16_t>(APD_GET(carrier_lock, APD_CR_LOCK_METRIC)) / 32768.0,
                static_cast<int16_t>(APD_GET(symbol_gain, APD_SS_GAIN_LOCK_METRIC)),
                APD_GET(symbol_gain, APD_SS_GAIN_GAIN));
  }
  Report::get().note("deepest FIFO level after a sink stall: %u", deepest);
  report_code_rate(bench, chain, "end of the count");
  CHECK(deepest >= 10, "sink stalls of %.0f symbols left at most %u symbols in the FIFO",
        kStallSymbols, deepest);

  // ALIGNMENT AND SLIPS
  const int64_t latest =
      static_cast<int64_t>(chain.sent_at_beat()[first]) - static_cast<int64_t>(first);
  const Alignment alignment =
      align_near(chain, bench, first, kAlignWindow, latest - 96, latest + 1);
  if (!CHECK(alignment.found, "no alignment of %zu soft symbols (best %zu agree)", kAlignWindow,
             alignment.agree)) {
    return;
  }
  std::vector<size_t> starts;
  for (size_t start = first; start + kSlipBlock <= last; start += kSlipBlock) {
    starts.push_back(start);
  }
  starts.push_back(last - kSlipBlock);
  size_t slipped = 0;
  for (size_t start : starts) {
    const Alignment block = align_near(chain, bench, start, kSlipBlock,
                                       alignment.offset - kSlipSearch,
                                       alignment.offset + kSlipSearch);
    if (!block.found || block.offset != alignment.offset || block.inverted != alignment.inverted) {
      std::printf("block at %zu: found %d, offset %lld, inverted %d, %zu agree\n", start - first,
                  block.found ? 1 : 0, static_cast<long long>(block.offset),
                  block.inverted ? 1 : 0, block.agree);
      ++slipped;
    }
  }
  CHECK(slipped == 0,
        "%zu blocks of %zu symbols are not at the first alignment, so a symbol was lost, "
        "added or inverted", slipped, kSlipBlock);

  // ERROR RATE AND LOSS
  const std::vector<uint8_t>& sent = bench.generator().symbols();
  const size_t errors = count_symbol_errors(chain.decisions(), first, last, sent, alignment);
  const size_t sent_first = static_cast<size_t>(static_cast<int64_t>(first) + alignment.offset);
  const size_t reference =
      bench.generator().reference_errors(sent_first, sent_first + setup.symbols);
  const double es_n0 = es_n0_db(setup.measure_cn0, setup.signal.symbol_rate);
  const LossFigure design = loss_of(errors, setup.symbols, es_n0, kConfidence);
  const LossFigure ideal = loss_of(reference, setup.symbols, es_n0, 0.999);
  Report::get().note("%zu symbols at %.2f Mchip/s, %.1f dB-Hz, Es/N0 %.3f dB: ideal BPSK SER %.5f",
                     setup.symbols, setup.signal.chip_rate * 1e-6, setup.measure_cn0, es_n0,
                     bpsk_symbol_error(es_n0));
  Report::get().note("design: %zu errors, SER %.5f, loss %.3f dB (95%% interval %.3f to %.3f dB)",
                     errors, design.rate, design.loss, design.loss_low, design.loss_high);
  Report::get().note("ideal receiver on the same samples: %zu errors, SER %.5f, loss %.3f dB "
                     "(99.9%% interval %.3f to %.3f dB)",
                     reference, ideal.rate, ideal.loss, ideal.loss_low, ideal.loss_high);
  const LossFigure model =
      report_split(receiver, sent, sent_first, sent_first + setup.symbols, es_n0, ideal);
  Report::get().note("design loss %.3f dB, model with every loop live %.3f dB, ideal receiver "
                     "%.3f dB",
                     design.loss, model.loss, ideal.loss);
  CHECK(ideal.loss_low <= 0.0 && ideal.loss_high >= 0.0,
        "the ideal receiver on the stimulus is off the BPSK curve, so the C/N0 is not as set");
  CHECK(design.loss <= kLossLimitDb, "symbol-error loss %.3f dB exceeds the %.1f dB limit",
        design.loss, kLossLimitDb);

  // PAIRED DECISIONS AGAINST THE MODEL
  // The design must not make more errors than the model with every loop live beyond what chance
  // gives. The symbols that only one of the two gets wrong decide (a McNemar test).
  const RxTracker& live = receiver.trackers().front();
  size_t design_only = 0, model_only = 0;
  for (size_t index = 0; index < setup.symbols; ++index) {
    const size_t symbol = sent_first + index;
    const bool design_wrong =
        chain.decisions()[first + index] != (sent[symbol] ^ (alignment.inverted ? 1 : 0));
    const bool model_wrong = symbol >= live.decided().size() || !live.decided()[symbol] ||
                             live.decisions()[symbol] != sent[symbol];
    design_only += design_wrong && !model_wrong ? 1 : 0;
    model_only += model_wrong && !design_wrong ? 1 : 0;
  }
  const double spread = std::sqrt(static_cast<double>(design_only + model_only));
  const double score =
      spread > 0.0 ? (static_cast<double>(design_only) - static_cast<double>(model_only)) / spread
                   : 0.0;
  Report::get().note("paired with the model: %zu errors of the design alone, %zu of the model "
                     "alone, %.2f standard deviations",
                     design_only, model_only, score);
  CHECK(score <= kPairedLimit,
        "the design makes %.2f standard deviations more errors than the model on the same samples",
        score);
  check_stream_protocol(bench);
}

void test_symbol_errors_model(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  ChainDriver chain(bench, setup);
  IfGenerator& generator = bench.generator();
  if (!CHECK(setup.measure_cn0 > 0.0 && setup.track_registers.ok(),
             "symbol-error run needs +measure_cn0 and +track_registers")) {
    return;
  }

  // RECEIVER MODEL ALONE
  const RxSignal signal = model_signal(setup);
  RxReceiver receiver(
      model_settings(measurement_words(chain, setup.track_registers), setup.signal.sample_rate),
      signal);
  add_split(receiver);
  generator.set_observer(&feed_receiver, &receiver);
  generator.set_cn0(setup.measure_cn0);

  // The VGA word is held where the front-end AGC settles on the harness noise, since no RTL
  // drives it here.
  const uint64_t settle_cycles = static_cast<uint64_t>(0.002 * setup.signal.sample_rate);
  for (uint64_t cycle = 0; cycle < settle_cycles; ++cycle) generator.next(kModelVgaWord);
  receiver.start();
  const size_t first = generator.symbol_now() + setup.settle_symbols;
  const size_t last = first + setup.symbols;
  const uint64_t budget = setup.max_cycles ? setup.max_cycles : UINT64_MAX;
  while (generator.symbol_now() < last + 2) {
    if (generator.cycle() >= budget) {
      Report::get().fail("cycle budget spent before symbol %zu", last + 2);
      return;
    }
    generator.next(kModelVgaWord);
  }

  // SPLIT
  const double es_n0 = es_n0_db(setup.measure_cn0, setup.signal.symbol_rate);
  const size_t reference = generator.reference_errors(first, last);
  const LossFigure ideal = loss_of(reference, setup.symbols, es_n0, 0.999);
  Report::get().note("%zu symbols at %.2f Mchip/s, %.1f dB-Hz, Es/N0 %.3f dB, ideal receiver %zu "
                     "errors, loss %.3f dB",
                     setup.symbols, setup.signal.chip_rate * 1e-6, setup.measure_cn0, es_n0,
                     reference, ideal.loss);
  const LossFigure live = report_split(receiver, generator.symbols(), first, last, es_n0, ideal);
  CHECK(ideal.loss_low <= 0.0 && ideal.loss_high >= 0.0,
        "the ideal receiver on the stimulus is off the BPSK curve, so the C/N0 is not as set");
  CHECK(live.loss <= kLossLimitDb, "model loss %.3f dB with every loop live exceeds the %.1f dB "
        "limit", live.loss, kLossLimitDb);
}

void test_code_dropout(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  chain.set_verbose(setup.verbose);
  bench.axis().set_ready_probability(setup.ready_probability);
  if (!CHECK(setup.fade_seconds > 0.0, "code dropout run needs +fade_ms")) return;
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  const size_t symbols = 500;
  const uint64_t phase_budget = static_cast<uint64_t>((symbols + 100) * symbol_cycles * 1.5);

  // LOCK AND AIDING
  bench.hardware_reset(20);
  bench.run(8);
  if (!bring_up(bench, chain, setup, setup.max_cycles)) return;
  report_code_rate(bench, chain, "before the fade");
  if (!chain.collect_checked(symbols, phase_budget, "before the fade")) return;
  if (!chain.check_symbols(0, chain.decisions().size(), "before the fade")) return;
  const uint32_t dropouts_before =
      APD_GET(bench.read(APD_DROPOUT_COUNT), APD_DROPOUT_COUNT_DROPOUTS);

  // FADE
  LockWatch watch;
  bench.generator().set_signal(false);
  Report::get().note("signal off at %.3f ms for %.1f ms", milliseconds(bench),
                     setup.fade_seconds * 1e3);
  watch_until(bench, chain, watch, kWholeBudget,
              static_cast<uint64_t>(setup.fade_seconds * setup.signal.sample_rate));
  report_code_rate(bench, chain, "end of the fade");
  bench.generator().set_signal(true);

  // RECOVERY
  const bool back = watch_until(bench, chain, watch, APD_STATE_DATA_VALID, setup.max_cycles);
  const uint32_t dropouts =
      APD_GET(bench.read(APD_DROPOUT_COUNT), APD_DROPOUT_COUNT_DROPOUTS) - dropouts_before;
  Report::get().note("after the fade: lowest state %s, %u dropouts, PN lock dropped %d, carrier "
                     "lock dropped %d",
                     state_name(watch.lowest_state), dropouts, watch.pn_dropped ? 1 : 0,
                     watch.carrier_dropped ? 1 : 0);
  CHECK(watch.carrier_dropped && dropouts >= 1 && watch.lowest_state <= APD_STATE_CARRIER_SWEEP,
        "the fade did not cause a carrier dropout, so the case did not run");
  CHECK(!watch.pn_dropped && watch.lowest_state >= APD_STATE_CARRIER_SWEEP,
        "code lock lost in the fade (PN lock dropped %d, lowest state %s)",
        watch.pn_dropped ? 1 : 0, state_name(watch.lowest_state));
  if (!CHECK(back, "DATA_VALID not reached again after the fade")) return;
  Report::get().note("DATA_VALID again at %.3f ms", milliseconds(bench));
  report_code_rate(bench, chain, "after the fade");

  const size_t early = chain.decisions().size();
  if (!chain.collect_checked(symbols, phase_budget, "after the fade")) return;
  chain.check_symbols(early, chain.decisions().size(), "after the fade");
  check_stream_protocol(bench);
}

void test_design_point(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  bench.axis().set_ready_probability(setup.ready_probability);

  // RESET VALUES IN USE
  bench.hardware_reset(20);
  bench.run(8);
  size_t differ = 0;
  for (const ConfigRegister& reg : config_registers()) {
    differ += bench.read(reg.address + APD_ACTIVE_OFFSET) != reg.reset ? 1 : 0;
  }
  CHECK(differ == 0, "%zu active registers differ from the reset values of the header", differ);
  const uint32_t segment = bench.read(APD_ACQ_SEGMENT + APD_ACTIVE_OFFSET);
  Report::get().note("reset values: dwell_len %u, bin_count %u, sweep_low %d, sweep_step %u",
                     APD_GET(segment, APD_ACQ_SEGMENT_DWELL_LEN),
                     APD_GET(bench.read(APD_ACQ_BINS + APD_ACTIVE_OFFSET), APD_ACQ_BINS_BIN_COUNT),
                     static_cast<int32_t>(bench.read(APD_CR_SWEEP_LOW + APD_ACTIVE_OFFSET)),
                     bench.read(APD_CR_SWEEP_STEP + APD_ACTIVE_OFFSET));

  // ENABLE ONLY
  chain.enable(true);
  const uint64_t enable_cycle = bench.cycle();
  const uint64_t progress_cycles = static_cast<uint64_t>(0.01 * setup.signal.sample_rate);
  bool reached = false;
  while (!reached && bench.cycle() + progress_cycles < setup.max_cycles) {
    reached = chain.wait_for_state(APD_STATE_DATA_VALID, progress_cycles);
    if (!reached) {
      std::printf("  %.0f ms: RX_EVENTS 0x%03x, %.0f s wall\n", milliseconds(bench),
                  bench.read(APD_RX_EVENTS), bench.wall_seconds());
      std::fflush(stdout);
    }
  }
  if (!CHECK(reached, "DATA_VALID not reached within %llu cycles (state %s)",
             static_cast<unsigned long long>(setup.max_cycles), state_name(chain.state()))) {
    return;
  }
  Report::get().note("DATA_VALID reached after %.3f ms with only CTRL.ENABLE written",
                     milliseconds(bench));
  report_state_times(chain, bench, enable_cycle);
  chain.print_status();

  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  const uint64_t budget = static_cast<uint64_t>((setup.symbols + 100) * symbol_cycles * 1.5);
  if (!chain.collect_checked(setup.symbols, budget, "design point")) return;

  // SYMBOLS AGAINST IDEAL BPSK
  const size_t count = chain.decisions().size();
  const int64_t latest = static_cast<int64_t>(chain.sent_at_beat()[0]);
  const Alignment alignment = align_near(chain, bench, 0, kAlignWindow, latest - 96, latest + 1);
  if (!CHECK(alignment.found, "no alignment of %zu soft symbols (best %zu agree)", kAlignWindow,
             alignment.agree)) {
    return;
  }
  const size_t errors =
      count_symbol_errors(chain.decisions(), 0, count, bench.generator().symbols(), alignment);
  const double es_n0 = es_n0_db(setup.signal.cn0_dbhz, setup.signal.symbol_rate);
  const LossFigure figure = loss_of(errors, count, es_n0, kConfidence);
  const size_t allowed =
      poisson_quantile(bpsk_symbol_error(es_n0 - kLossLimitDb) * static_cast<double>(count), 0.999);
  Report::get().note("design point: %zu errors in %zu symbols, loss %.2f dB (95%% interval %.2f "
                     "to %.2f dB), %zu allowed",
                     errors, count, figure.loss, figure.loss_low, figure.loss_high, allowed);
  CHECK(errors <= allowed, "%zu symbol errors at the design point, %zu allowed", errors, allowed);
  check_stream_protocol(bench);
}

}  // namespace apd
