#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "expect.h"
#include "link_common.h"

namespace apd {

namespace {

constexpr double kWordHz = 0.0776102;           // Hz per Doppler word LSB
constexpr uint32_t kGuardStep = 0xFFFFFFu;      // one sweep step moves the word by 5.1 kHz
constexpr int32_t kGuardLimit = 773094;         // ±60 kHz
constexpr double kPullInLimitHz = 12000.0;      // V1 bound of 10.17 kHz and some margin
constexpr size_t kMeanWindow = 16;              // probes, eight loop updates
constexpr uint64_t kProbeInterval = 384;        // two probes per half-symbol at 216 ksym/s
constexpr double kHalfChipsPerChip = 2.0;
constexpr double kBasebandRate = 1e9 / 3.0 / 16.0;
constexpr double kRateCheckChipsPerSecond = 20.0;  // coast rate above which a step is checked

double chips_per_second(int64_t offset) {
  return offset / 281474976710656.0 * kBasebandRate / kHalfChipsPerChip;
}

struct PassResult {
  bool recovered = false;
  bool searched = false;
  unsigned first_below = APD_STATE_DATA_VALID;
  unsigned sweep_entries = 0;
  double fade_ms = 0.0;
  double recovery_ms = 0.0;  // from the first state below SYMBOL_SYNC to DATA_VALID
  uint32_t dropouts = 0;
  uint32_t later_dropouts = 0;  // after the first state below SYMBOL_SYNC
  uint32_t timeouts = 0;
  std::string path;
};

// Probes the chain every kProbeInterval cycles and keeps every probe
class ProbeLog {
 public:
  explicit ProbeLog(Link& link) : link_(link) {}

  const Probe& take() {
    probes_.push_back(link_.probe());
    return probes_.back();
  }

  // Probes for the given cycles, stops early once stop() holds for the latest probe
  template <class Stop>
  bool run(uint64_t cycles, Stop stop) {
    const uint64_t end = link_.bench().cycle() + cycles;
    while (link_.bench().cycle() < end) {
      if (stop(take())) return true;
      link_.bench().run(kProbeInterval);
    }
    return stop(take());
  }

  const std::vector<Probe>& probes() const { return probes_; }
  size_t size() const { return probes_.size(); }

 private:
  Link& link_;
  std::vector<Probe> probes_;
};

// Every lock that the state watches, as the supervisor requires for a store
bool both_locks(const Probe& probe) {
  uint32_t locks = APD_RX_EVENTS_PN_LOCK_MASK | APD_RX_EVENTS_CARRIER_LOCK_MASK;
  if (probe.state == APD_STATE_DATA_VALID) locks |= APD_RX_EVENTS_SYMBOL_LOCK_MASK;
  return (probe.events & locks) == locks && probe.state >= APD_STATE_CARRIER_TRACK;
}

// A sweep that steps even a few times in a fast pass then carries the word tens of kHz away,
// far outside what the bounded pull-in loop can reach
struct SweepGuard {
  uint32_t step, low, high;
};

SweepGuard arm_guard(Link& link) {
  TopBench& bench = link.bench();
  SweepGuard saved{bench.read(APD_CR_SWEEP_STEP), bench.read(APD_CR_SWEEP_LOW),
                   bench.read(APD_CR_SWEEP_HIGH)};
  bench.write(APD_CR_SWEEP_STEP, kGuardStep);
  bench.write(APD_CR_SWEEP_LOW, static_cast<uint32_t>(-kGuardLimit));
  bench.write(APD_CR_SWEEP_HIGH, static_cast<uint32_t>(kGuardLimit));
  CHECK(link.apply(), "apply of the sweep guard refused");
  return saved;
}

void disarm_guard(Link& link, const SweepGuard& saved) {
  TopBench& bench = link.bench();
  bench.write(APD_CR_SWEEP_STEP, saved.step);
  bench.write(APD_CR_SWEEP_LOW, saved.low);
  bench.write(APD_CR_SWEEP_HIGH, saved.high);
  CHECK(link.apply(), "apply of the sweep settings refused");
}

// Checks what the document states for a fast pass: the Doppler word held at the stored value
// through PN_VERIFY and CODE_PULLIN, no sweep step afterwards, the code rate kept while coasting
// and the code loop starting from it
void check_fast_pass(const std::vector<Probe>& probes, size_t fade_index, size_t dropout_index,
                     const SignalConfig& signal, double if_offset, bool guarded) {
  if (fade_index > 0) {
    Report::get().note("before the fade: Doppler word %.1f Hz, code rate %.2f chip/s",
                       probes[fade_index - 1].doppler * kWordHz,
                       chips_per_second(probes[fade_index - 1].rate));
  }

  // STORED DOPPLER
  // The supervisor stores the word at every half-symbol with every watched lock held, so the
  // stored value lies between the words of the last locked probes.
  // A probe can miss the last update before the locks fell, so the range is widened by the
  // largest step between locked probes.
  std::vector<int32_t> locked;
  int64_t locked_rate = 0;
  for (size_t index = dropout_index; index-- > fade_index && locked.size() < 8;) {
    if (!both_locks(probes[index])) continue;
    if (locked.empty()) locked_rate = probes[index].rate;
    locked.push_back(probes[index].doppler);
  }
  if (!CHECK(!locked.empty(), "no probe with PN and carrier lock before the dropout")) return;
  int32_t step = 2;
  for (size_t index = 1; index < locked.size(); ++index) {
    step = std::max(step, std::abs(locked[index] - locked[index - 1]) + 2);
  }
  const int32_t low = *std::min_element(locked.begin(), locked.begin() + std::min<size_t>(4,
                                        locked.size())) - step;
  const int32_t high = *std::max_element(locked.begin(), locked.begin() + std::min<size_t>(4,
                                         locked.size())) + step;
  const double true_hz =
      signal.doppler + signal.doppler_rate * probes[dropout_index].cycle / signal.sample_rate -
      if_offset;
  Report::get().note("stored Doppler between %.1f and %.1f Hz, stimulus %.1f Hz at the dropout, "
                     "code Doppler %.2f chip/s", low * kWordHz, high * kWordHz, true_hz,
                     signal.chip_rate * (true_hz + if_offset) / signal.rf_frequency);

  // PASS UP TO CARRIER_TRACK
  bool have_held = false;
  int32_t held = 0;
  unsigned held_wrong = 0, far_from_stored = 0, coast_moved = 0;
  double widest = 0.0;
  std::vector<int32_t> window;
  bool have_coast = false, pullin_seen = false;
  int64_t coast_rate = 0, first_integrator = 0, first_pullin_rate = 0;
  for (size_t index = dropout_index; index < probes.size(); ++index) {
    const Probe& probe = probes[index];
    if (probe.state >= APD_STATE_CARRIER_TRACK || probe.state <= APD_STATE_PN_SEARCH) break;
    if (probe.state == APD_STATE_PN_VERIFY || probe.state == APD_STATE_CODE_PULLIN) {
      if (!have_held) {
        held = probe.doppler;
        have_held = true;
      }
      held_wrong += probe.doppler != held ? 1 : 0;
    }
    if (probe.state == APD_STATE_PN_VERIFY) {
      if (!have_coast) {
        coast_rate = probe.rate;
        have_coast = true;
      }
      coast_moved += probe.rate != coast_rate ? 1 : 0;
    }
    if (probe.state == APD_STATE_CODE_PULLIN && !pullin_seen) {
      first_integrator = probe.integrator;
      first_pullin_rate = probe.rate;
      pullin_seen = true;
    }
    // The proportional term swings the word by several kHz per update at low C/N0, so the
    // mean over a few updates is held against the V1 bound instead of each probe.
    if (probe.state < APD_STATE_CARRIER_SWEEP) continue;
    const int32_t reference = have_held ? held : (low + high) / 2;
    window.push_back(probe.doppler - reference);
    if (window.size() > kMeanWindow) window.erase(window.begin());
    if (window.size() < kMeanWindow) continue;
    double mean = 0.0;
    for (const int32_t value : window) mean += value;
    const double distance = std::fabs(mean / kMeanWindow) * kWordHz;
    widest = std::max(widest, distance);
    far_from_stored += distance > kPullInLimitHz ? 1 : 0;
  }
  if (have_held) {
    Report::get().note("Doppler word in PN_VERIFY and CODE_PULLIN %.1f Hz, %u probes off it",
                       held * kWordHz, held_wrong);
    CHECK(held_wrong == 0, "Doppler word moved in %u probes of PN_VERIFY and CODE_PULLIN",
          held_wrong);
    CHECK(held >= low && held <= high,
          "Doppler word %d held in the fast pass, stored value between %d and %d", held, low,
          high);
  }
  std::string trace;
  unsigned traced = 0;
  for (size_t index = dropout_index; index < probes.size() && traced < 48; ++index) {
    const Probe& probe = probes[index];
    if (probe.state >= APD_STATE_CARRIER_TRACK) break;
    if (probe.state < APD_STATE_CARRIER_SWEEP) continue;
    char text[24];
    std::snprintf(text, sizeof text, " %.0f", probe.doppler * kWordHz);
    trace += text;
    ++traced;
  }
  Report::get().note("Doppler word in Hz from the CARRIER_SWEEP entry, every %llu cycles:%s",
                     static_cast<unsigned long long>(kProbeInterval), trace.c_str());
  Report::get().note("fast pass: Doppler word within %.1f Hz of the stored value over %zu probes "
                     "in the mean%s", widest, kMeanWindow,
                     guarded ? ", with sweep_step at its maximum and limits at ±60 kHz" : "");
  CHECK(far_from_stored == 0, "mean Doppler word more than %.0f Hz from the stored value in %u "
        "windows of the fast pass", kPullInLimitHz, far_from_stored);

  // COAST RATE AGAINST THE STIMULUS
  // The fast verify searches reacq_window half-chips either side of the coasting replica, so the
  // rate error times the time from the loss of the signal to the end of the fast PN_VERIFY must
  // stay inside half of that window.
  if (have_coast && link_number("coast_check", 0) != 0) {
    size_t last_verify = dropout_index;
    for (size_t index = dropout_index; index < probes.size(); ++index) {
      if (probes[index].state == APD_STATE_PN_VERIFY) last_verify = index;
      if (probes[index].state >= APD_STATE_CARRIER_TRACK) break;
    }
    const double fade_time = probes[fade_index].cycle / signal.sample_rate;
    const double true_rate = signal.chip_rate *
                             (signal.doppler + signal.doppler_rate * fade_time) / signal.rf_frequency;
    // A fast pass may start up to timeout_reacq after the last locked half-symbol, so the span
    // is at least that age.
    const double longest_age =
        APD_GET(APD_SUP_REACQ_RESET, APD_SUP_REACQ_TIMEOUT_REACQ) * 65536.0 / signal.sample_rate;
    const double span = std::max(
        longest_age, (probes[last_verify].cycle - probes[fade_index].cycle) / signal.sample_rate);
    const double window_chips =
        APD_GET(APD_SUP_REACQ_RESET, APD_SUP_REACQ_REACQ_WINDOW) / kHalfChipsPerChip;
    const double allowed = 0.5 * window_chips / span;
    const double error = chips_per_second(coast_rate) - true_rate;
    Report::get().note("coast rate %.3f chip/s, code Doppler of the stimulus at the fade %.3f "
                       "chip/s, error %+.3f chip/s, allowed %.3f chip/s over %.1f ms from the fade "
                       "to the end of the fast verify",
                       chips_per_second(coast_rate), true_rate, error, allowed, span * 1e3);
    CHECK(std::fabs(error) <= allowed, "coast rate %.3f chip/s is %+.3f chip/s off the stimulus, "
          "%.3f allowed", chips_per_second(coast_rate), error, allowed);
  }

  // CODE RATE
  if (have_coast) {
    Report::get().note("code rate at the last locked probe %.2f chip/s, while coasting %.2f "
                       "chip/s, %u probes off it; first CODE_PULLIN probe: rate %.2f chip/s, loop "
                       "integrator %.2f chip/s",
                       chips_per_second(locked_rate), chips_per_second(coast_rate), coast_moved,
                       chips_per_second(first_pullin_rate), chips_per_second(first_integrator));
    CHECK(coast_moved == 0, "code rate moved in %u probes of the fast PN_VERIFY", coast_moved);
    if (pullin_seen && std::fabs(chips_per_second(coast_rate)) > kRateCheckChipsPerSecond) {
      CHECK(std::fabs(chips_per_second(first_pullin_rate - coast_rate)) <
                0.25 * std::fabs(chips_per_second(coast_rate)),
            "code rate stepped from %.2f to %.2f chip/s when the coast ended",
            chips_per_second(coast_rate), chips_per_second(first_pullin_rate));
    }
  }
}

// Spread of the code rate and Doppler word in DATA_VALID, the values a coast or a store picks from
void report_rates(const std::vector<Probe>& probes, size_t first) {
  double rate_sum = 0.0, rate_square = 0.0, word_sum = 0.0, word_square = 0.0, count = 0.0;
  for (size_t index = first; index < probes.size(); ++index) {
    const double rate = chips_per_second(probes[index].rate);
    const double word = probes[index].doppler * kWordHz;
    rate_sum += rate;
    rate_square += rate * rate;
    word_sum += word;
    word_square += word * word;
    count += 1.0;
  }
  if (count < 2.0) return;
  const double rate_mean = rate_sum / count, word_mean = word_sum / count;
  Report::get().note("over %.0f probes before the fade: code rate %.2f chip/s (rms %.2f), Doppler "
                     "word %.1f Hz (rms %.1f)", count, rate_mean,
                     std::sqrt(std::max(0.0, rate_square / count - rate_mean * rate_mean)),
                     word_mean, std::sqrt(std::max(0.0, word_square / count - word_mean * word_mean)));
}

// One fade and recovery. The signal returns at the first probe below SYMBOL_SYNC plus
// extra_ms, so the dropout itself is as short as detection allows.
PassResult fade_and_recover(Link& link, ProbeLog& log, const TestSetup& setup, bool fast,
                            double extra_ms, bool guarded) {
  TopBench& bench = link.bench();
  PassResult result;
  const uint32_t dropouts_before = link.dropouts();
  const uint32_t timeouts_before = link.timeouts();

  // FADE UNTIL THE DROPOUT
  const size_t fade_index = log.size();
  const uint64_t fade_start = bench.cycle();
  bench.generator().set_signal(false);
  log.run(link.cycles(link_number("fade_max_ms", 60.0)),
          [](const Probe& probe) { return probe.state < APD_STATE_SYMBOL_SYNC; });
  const size_t dropout_index = log.size() - 1;
  const uint64_t dropout_cycle = log.probes().back().cycle;
  const uint32_t dropouts_at_start = link.dropouts();
  if (extra_ms > 0.0) log.run(link.cycles(extra_ms), [](const Probe&) { return false; });
  bench.generator().set_signal(true);
  result.fade_ms = link.milliseconds(bench.cycle() - fade_start);

  // RECOVERY
  result.recovered = log.run(link.cycles(link_number("recovery_ms", 80.0)), [](const Probe& probe) {
    return probe.state == APD_STATE_DATA_VALID;
  });
  unsigned last = APD_STATE_DATA_VALID;
  for (size_t index = fade_index; index < log.size(); ++index) {
    const unsigned state = log.probes()[index].state;
    if (state == last) continue;
    result.path += std::string(" ") + state_name(state);
    result.searched |= state == APD_STATE_PN_SEARCH;
    result.sweep_entries += state == APD_STATE_CARRIER_SWEEP ? 1 : 0;
    if (result.first_below == APD_STATE_DATA_VALID && state < APD_STATE_SYMBOL_SYNC) {
      result.first_below = state;
    }
    last = state;
  }
  result.recovery_ms = link.milliseconds(log.probes().back().cycle - dropout_cycle);
  result.dropouts = link.dropouts() - dropouts_before;
  result.later_dropouts = link.dropouts() - dropouts_at_start;
  result.timeouts = link.timeouts() - timeouts_before;
  Report::get().note("%s pass: fade of %.3f ms, states%s, %u dropouts, %u timeouts, DATA_VALID "
                     "%.3f ms after the dropout",
                     fast ? "fast" : "full", result.fade_ms, result.path.c_str(), result.dropouts,
                     result.timeouts, result.recovery_ms);

  if (fast && extra_ms == 0.0 && result.recovered) {
    check_fast_pass(log.probes(), fade_index, dropout_index, setup.signal, setup.if_offset,
                    guarded);
  }
  return result;
}

}  // namespace

void test_reacquisition(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  ProbeLog log(link);
  bench.axis().set_ready_probability(setup.ready_probability);
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  const uint64_t collect_budget = static_cast<uint64_t>(500 * symbol_cycles * 2);
  const bool compare = link_number("compare", 1) != 0;
  const bool guarded = link_number("guard", 1) != 0;
  const double extra_ms = link_number("extra_fade_ms", 0.0);

  // BRING-UP
  bench.hardware_reset(20);
  bench.run(8);
  if (!chain.program()) return;
  chain.clear_causes();
  chain.enable(true);
  if (!CHECK(link.run_until(APD_STATE_DATA_VALID, link.cycles(60.0)),
             "DATA_VALID not reached (state %s)", state_name(link.state()))) {
    chain.print_status();
    return;
  }
  Report::get().note("DATA_VALID reached after %.3f ms", link.now_ms());
  if (!chain.collect_checked(200, collect_budget, "before the fades")) return;
  chain.check_symbols(0, chain.decisions().size(), "before the fades");

  // LONG AIDED TRACK
  const double track_ms = link_number("track_ms", 0.0);
  if (track_ms > 0.0) {
    const uint64_t stop = bench.cycle() + link.cycles(track_ms);
    const uint64_t report_every = link.cycles(1000.0);
    uint64_t next_report = bench.cycle() + report_every;
    while (bench.cycle() < stop) {
      const uint64_t chunk = std::min<uint64_t>(stop - bench.cycle(), report_every);
      if (!CHECK(link.hold(chunk, APD_STATE_DATA_VALID, APD_STATE_DATA_VALID, 16384),
                 "DATA_VALID lost at %.1f ms of the long track", link.now_ms())) {
        chain.print_status();
        return;
      }
      if (bench.cycle() >= next_report) {
        const Probe probe = link.probe();
        Report::get().note("%.0f ms: Doppler word %.1f Hz, code rate %.2f chip/s, stimulus %.2f "
                           "chip/s", link.now_ms(), probe.doppler * kWordHz,
                           chips_per_second(probe.rate),
                           setup.signal.chip_rate * bench.generator().doppler_now() /
                               setup.signal.rf_frequency);
        next_report += report_every;
      }
      chain.forget_beats();
    }
  }

  // TRACKING LEVEL
  if (setup.measure_cn0 > 0.0) {
    if (!chain.apply_runtime(setup.track_registers)) return;
    bench.generator().set_cn0(setup.measure_cn0);
    Report::get().note("C/N0 set to %.1f dB-Hz at %.3f ms", setup.measure_cn0, link.now_ms());
    if (!CHECK(link.hold(link.cycles(link_number("settle_ms", 10.0)), APD_STATE_DATA_VALID,
                         APD_STATE_DATA_VALID),
               "DATA_VALID lost at %.1f dB-Hz before the fade", setup.measure_cn0)) {
      return;
    }
  }

  PassResult passes[2];
  for (int fast = compare ? 0 : 1; fast < 2; ++fast) {
    link.write_field(APD_SUP_REACQ, APD_SUP_REACQ_REACQ_ENABLE_MASK, fast);
    CHECK(link.apply(), "apply of reacq_enable refused in DATA_VALID");
    const bool guard_pass = fast && guarded && extra_ms == 0.0;
    SweepGuard saved{};
    if (guard_pass) saved = arm_guard(link);
    const size_t hold_index = log.size();
    log.run(link.cycles(2.0), [](const Probe&) { return false; });
    report_rates(log.probes(), hold_index);

    PassResult& pass = passes[fast];
    pass = fade_and_recover(link, log, setup, fast, extra_ms, guard_pass);
    if (guard_pass) disarm_guard(link, saved);
    if (!CHECK(pass.recovered, "DATA_VALID not reached again after the %s pass",
               fast ? "fast" : "full")) {
      chain.print_status();
      return;
    }
    CHECK(pass.first_below < APD_STATE_SYMBOL_SYNC && pass.dropouts >= 1,
          "the fade caused no PN or carrier dropout");

    if (!fast) {
      CHECK(pass.first_below == APD_STATE_PN_SEARCH || pass.first_below == APD_STATE_CARRIER_SWEEP,
            "full sequence entered %s first", state_name(pass.first_below));
    } else if (extra_ms == 0.0) {
      CHECK(pass.first_below == APD_STATE_PN_VERIFY || pass.first_below == APD_STATE_CARRIER_SWEEP,
            "fast reacquisition entered %s first", state_name(pass.first_below));
      CHECK(!pass.searched, "fast reacquisition went through PN_SEARCH");
      CHECK(pass.sweep_entries <= 1, "CARRIER_SWEEP entered %u times in a fast pass",
            pass.sweep_entries);
      CHECK(pass.timeouts == 0, "%u timeouts in a fast pass", pass.timeouts);
      CHECK(pass.later_dropouts == 0, "%u dropouts during a fast pass", pass.later_dropouts);
    } else {
      // FALLBACK
      // The signal is still off when the fast verify runs, so it must fail and hand over to
      // the full sequence.
      CHECK(pass.first_below == APD_STATE_PN_VERIFY, "fast pass entered %s first",
            state_name(pass.first_below));
      CHECK(pass.searched, "a fast verify without signal did not fall back to PN_SEARCH");
    }

    // Below 60 dB-Hz the symbol error rate is too high for the alignment of the symbol check,
    // so only the stream is collected there.
    chain.forget_beats();
    if (!chain.collect_checked(200, collect_budget, "after a fade")) return;
    if (setup.measure_cn0 == 0.0) chain.check_symbols(20, chain.decisions().size(), "after a fade");
  }

  // After a carrier dropout the full sequence also restarts the sweep from the last tracked
  // frequency, so only a pass that skips the search is expected to be quicker.
  if (compare) {
    Report::get().note("DATA_VALID after the dropout: fast %.3f ms, full %.3f ms",
                       passes[1].recovery_ms, passes[0].recovery_ms);
    if (passes[1].first_below == APD_STATE_PN_VERIFY) {
      CHECK(passes[1].recovery_ms < passes[0].recovery_ms,
            "fast reacquisition took %.3f ms, the full sequence %.3f ms", passes[1].recovery_ms,
            passes[0].recovery_ms);
    }
  }
}

}  // namespace apd
