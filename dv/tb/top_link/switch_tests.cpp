#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "expect.h"
#include "link_common.h"
#include "symbols.h"

namespace apd {

namespace {

constexpr uint64_t kPollCycles = 2048;
constexpr double kGainProbeMs = 0.25;
constexpr size_t kGainMean = 4;          // probes in the running mean of the arm gain
constexpr size_t kAlignWindow = 1024;    // symbols, enough at an Es/N0 near -2 dB
constexpr double kImplementationLossDb = 0.3;

double milliseconds_between(const Link& link, uint64_t from, uint64_t to) {
  return link.milliseconds(to - from);
}

// Hardware reset, program, fast reacquisition on or off, enable and DATA_VALID
bool start_link(Link& link, const TestSetup& setup, bool fast, uint64_t budget) {
  TopBench& bench = link.bench();
  ChainDriver& chain = link.chain();
  bench.hardware_reset(20);
  bench.run(8);
  if (!chain.program()) return false;

  // Both settings are written the same way, so that passes with and without fast
  // reacquisition stay cycle for cycle on the same samples.
  link.write_field(APD_SUP_REACQ, APD_SUP_REACQ_REACQ_ENABLE_MASK, fast ? 1 : 0);
  if (!CHECK(link.apply(), "apply of reacq_enable refused in IDLE")) return false;
  chain.clear_causes();
  chain.enable(true);
  const bool reached = link.run_until(APD_STATE_DATA_VALID, budget, kPollCycles);
  CHECK(reached, "DATA_VALID not reached within %.1f ms (state %s)", link.milliseconds(budget),
        state_name(link.state()));
  if (!reached) {
    chain.print_status();
    return false;
  }
  Report::get().note("DATA_VALID reached after %.3f ms", link.now_ms());
  return true;
}

// Run-time fields of the level, the step itself and the settling time in DATA_VALID
bool step_to_level(Link& link, const TestSetup& setup, double level) {
  if (setup.track_registers.ok() && !link.chain().apply_runtime(setup.track_registers)) {
    return false;
  }
  link.bench().generator().set_cn0(level);
  Report::get().note("C/N0 set to %.1f dB-Hz at %.3f ms", level, link.now_ms());
  return CHECK(link.hold(link.cycles(link_number("settle_ms", 20.0)), APD_STATE_DATA_VALID,
                         APD_STATE_DATA_VALID),
               "DATA_VALID lost at %.1f dB-Hz before the fade", level);
}

struct Recovery {
  uint64_t fade_start = 0;
  uint64_t fade_end = 0;
  bool left = false;
  bool recovered = false;
  double recovery_ms = 0.0;  // from the end of the fade to DATA_VALID
  unsigned first_below = APD_STATE_DATA_VALID;
  bool searched = false;
  std::string path;
  uint32_t dropouts = 0;
};

// Watches the state after the signal returns. The lock detectors can declare the loss after the
// fade has ended, so the state is watched for watch_ms before a run that never left DATA_VALID
// counts as one without a dropout.
void watch_recovery(Link& link, Recovery& result, size_t first_change, uint64_t budget) {
  const uint64_t watch = link.cycles(link_number("watch_ms", 80.0));
  TopBench& bench = link.bench();
  while (bench.cycle() - result.fade_end < budget) {
    const unsigned state = link.poll();
    result.left |= state != APD_STATE_DATA_VALID;
    if (result.left && state == APD_STATE_DATA_VALID) {
      result.recovered = true;
      break;
    }
    if (!result.left && bench.cycle() - result.fade_end > watch) break;
    bench.run(kPollCycles);
  }
  if (result.recovered) {
    result.recovery_ms = milliseconds_between(link, result.fade_end, link.changes().back().cycle);
  }
  for (size_t index = first_change; index < link.changes().size(); ++index) {
    const unsigned state = link.changes()[index].state;
    result.path += std::string(" ") + state_name(state);
    result.searched |= state == APD_STATE_PN_SEARCH;
    if (result.first_below == APD_STATE_DATA_VALID && state < APD_STATE_SYMBOL_SYNC) {
      result.first_below = state;
    }
  }
}

// Signal off for the fade, then on again
Recovery fade_pass(Link& link, double fade_ms, uint64_t budget) {
  TopBench& bench = link.bench();
  Recovery result;
  const uint32_t dropouts_before = link.dropouts();
  const size_t first_change = link.changes().size();
  result.fade_start = bench.cycle();
  bench.generator().set_signal(false);
  const uint64_t fade_end = result.fade_start + link.cycles(fade_ms);
  while (bench.cycle() < fade_end) {
    link.poll();
    bench.run(std::min<uint64_t>(kPollCycles, fade_end - bench.cycle()));
  }
  bench.generator().set_signal(true);
  result.fade_end = bench.cycle();
  watch_recovery(link, result, first_change, budget);
  result.dropouts = link.dropouts() - dropouts_before;
  return result;
}

// Hard decisions after the change against the sent data, allowed the errors of ideal BPSK at
// the stimulus Es/N0 less the implementation loss, at 99.9 % confidence
bool check_noisy_symbols(Link& link, size_t count, const char* label) {
  TopBench& bench = link.bench();
  ChainDriver& chain = link.chain();
  const double symbol_cycles =
      bench.generator().config().sample_rate / bench.generator().config().symbol_rate;
  chain.forget_beats();
  if (!chain.collect(count, static_cast<uint64_t>((count + 200) * symbol_cycles * 1.5))) {
    return false;
  }
  const std::vector<uint8_t>& received = chain.decisions();
  const std::vector<uint8_t>& sent = bench.generator().symbols();
  const int64_t latest = static_cast<int64_t>(chain.sent_at_beat()[0]);
  const size_t window = std::min(kAlignWindow, received.size());
  const Alignment alignment =
      align_symbols(received, 0, window, sent, latest - 96, latest + 1, window * 3 / 10);
  if (!CHECK(alignment.found, "%s: no alignment of %zu soft symbols (best %zu agree)", label,
             window, alignment.agree)) {
    return false;
  }
  const size_t errors = count_symbol_errors(received, 0, received.size(), sent, alignment);
  const size_t sent_first = static_cast<size_t>(alignment.offset);
  const size_t reference =
      bench.generator().reference_errors(sent_first, sent_first + received.size());
  const SignalConfig& signal = bench.generator().config();
  const double es_n0 = es_n0_db(signal.cn0_dbhz, signal.symbol_rate);
  const double mean =
      bpsk_symbol_error(es_n0 - kImplementationLossDb) * static_cast<double>(received.size());
  const size_t allowed = poisson_quantile(mean, 0.999);
  Report::get().note("%s: %zu errors in %zu symbols at %.1f dB-Hz (ideal receiver %zu, ideal "
                     "BPSK less 0.3 dB %.1f, %zu allowed), sign %s",
                     label, errors, received.size(), signal.cn0_dbhz, reference, mean, allowed,
                     alignment.inverted ? "inverted" : "direct");
  return CHECK(errors <= allowed, "%s: %zu symbol errors, %zu allowed", label, errors, allowed);
}

uint32_t arm_gain(Link& link) {
  link.bench().write(APD_CTRL, link.chain().control() | APD_CTRL_SNAPSHOT_MASK);
  return APD_GET(link.bench().read(APD_CR_ARM_GAIN), APD_CR_ARM_GAIN_VALUE);
}

}  // namespace

// FADES WITH AND WITHOUT FAST REACQUISITION

void test_fade_reacq(VerilatedContext* context, const TestSetup& setup) {
  const double fade_ms = link_number("fade_ms", 0.0);
  const double level = setup.measure_cn0 > 0.0 ? setup.measure_cn0 : setup.signal.cn0_dbhz;
  if (!CHECK(fade_ms > 0.0, "fade run needs +fade_ms")) return;
  Recovery passes[2];
  for (int fast = 0; fast < 2; ++fast) {
    // A model can only join a context at time zero, so the second pass gets its own context
    // with the same random initial state.
    std::unique_ptr<VerilatedContext> own;
    if (fast) {
      own = std::make_unique<VerilatedContext>();
      own->randReset(context->randReset());
      own->randSeed(context->randSeed());
    }
    TopBench bench(fast ? own.get() : context, setup.signal, make_code(setup.code), setup.seed);
    SpeedGuard speed(bench);
    bench.watchdog().arm(setup.max_cycles);
    ChainDriver chain(bench, setup);
    Link link(bench, chain, setup);
    bench.axis().set_ready_probability(setup.ready_probability);
    Report::get().note("%s pass", fast ? "fast reacquisition" : "full sequence");

    if (!start_link(link, setup, fast != 0, link.cycles(link_number("acquire_ms", 1500.0)))) {
      return;
    }
    if (!step_to_level(link, setup, level)) return;

    Recovery& pass = passes[fast];
    pass = fade_pass(link, fade_ms, link.cycles(link_number("recovery_ms", 1500.0)));
    Report::get().note("%s pass: fade of %.1f ms at %.1f dB-Hz from %.3f ms, states%s, %u "
                       "dropouts, %s",
                       fast ? "fast" : "full", fade_ms, level, link.milliseconds(pass.fade_start),
                       pass.path.empty() ? " none" : pass.path.c_str(), pass.dropouts,
                       !pass.left ? "DATA_VALID held"
                                  : (pass.recovered ? "recovered" : "not recovered"));
    if (pass.recovered) {
      Report::get().note("%s pass: DATA_VALID %.3f ms after the end of the fade",
                         fast ? "fast" : "full", pass.recovery_ms);
    }
  }

  // The passes differ only in reacq_enable, which acts first at the dropout
  CHECK(passes[0].fade_start == passes[1].fade_start,
        "the fade started at cycle %llu and %llu, so the passes did not run on the same samples",
        static_cast<unsigned long long>(passes[0].fade_start),
        static_cast<unsigned long long>(passes[1].fade_start));
  const Recovery& full = passes[0];
  const Recovery& fast = passes[1];
  if (!full.left && !fast.left) {
    Report::get().note("the %.1f ms fade caused no dropout in either pass", fade_ms);
    return;
  }
  CHECK(full.recovered, "the full sequence did not reach DATA_VALID after the fade");
  CHECK(fast.recovered, "the fast pass did not reach DATA_VALID after the fade");
  CHECK(fast.first_below == APD_STATE_PN_VERIFY || fast.first_below == APD_STATE_CARRIER_SWEEP,
        "fast reacquisition entered %s first", state_name(fast.first_below));

  // Every fade here is shorter than the longest dropout for which a fast pass is tried, within
  // which the coasting replica must stay inside the verify window, so the pass must not fall back.
  CHECK(!fast.searched, "the fast pass fell back to PN_SEARCH (states%s)", fast.path.c_str());
  if (full.recovered && fast.recovered) {
    Report::get().note("fade of %.1f ms at %.1f dB-Hz: DATA_VALID after the fade, fast %.3f ms, "
                       "full %.3f ms", fade_ms, level, fast.recovery_ms, full.recovery_ms);
    CHECK(fast.recovery_ms < full.recovery_ms,
          "fast reacquisition took %.3f ms after the fade, the full sequence %.3f ms",
          fast.recovery_ms, full.recovery_ms);
  }
}

// ANTENNA SWITCH

void test_antenna_switch(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(setup.ready_probability);
  const double after = setup.measure_cn0;
  const double drop_db = link_number("drop_db", 6.0);
  const double before = after + drop_db;
  const double gap_ms = link_number("gap_ms", 1.0);
  const double phase = link_number("phase_deg", 90.0) * M_PI / 180.0;
  const double recovery_limit_ms = link_number("gain_recovery_ms", -1.0);
  const double tolerance = link_number("gain_tolerance", 0.1);
  if (!CHECK(after > 0.0 && recovery_limit_ms > 0.0,
             "antenna switch needs +measure_cn0 and +gain_recovery_ms")) {
    return;
  }

  // LOCK, THEN THE LEVEL BEFORE THE SWITCH
  if (!start_link(link, setup, false, link.cycles(link_number("acquire_ms", 1500.0)))) return;
  if (!step_to_level(link, setup, before)) return;
  double settled = 0.0;
  const int readings = 16;
  for (int reading = 0; reading < readings; ++reading) {
    settled += arm_gain(link);
    bench.run(link.cycles(kGainProbeMs));
  }
  settled /= readings;

  // SWITCH
  // The coherent AGC holds the signal power at the arms, so after the drop the gain must rise by
  // the amplitude ratio to bring the loop gain back.
  const double expected = settled * std::pow(10.0, drop_db / 20.0);
  const size_t first_change = link.changes().size();
  const uint32_t dropouts_before = link.dropouts();
  bench.generator().set_signal(false);
  bench.run(link.cycles(gap_ms));
  bench.generator().set_cn0(after);
  bench.generator().step_phase(phase);
  bench.generator().set_signal(true);
  const uint64_t back = bench.cycle();
  Report::get().note("switch at %.3f ms: %.1f ms gap, %.1f dB drop to %.1f dB-Hz, %.0f deg "
                     "phase step; arm gain %.4f before, %.4f expected after",
                     link.milliseconds(back), gap_ms, drop_db, after, phase * 180.0 / M_PI,
                     settled / 4096.0, expected / 4096.0);

  // GAIN RECOVERY
  std::vector<double> gains;
  std::vector<uint64_t> times;
  double last_outside = 0.0;
  bool ever_inside = false;
  const uint64_t watch_end = back + link.cycles(link_number("watch_ms", 100.0));
  while (bench.cycle() < watch_end) {
    link.poll();
    gains.push_back(arm_gain(link));
    times.push_back(bench.cycle());
    if (gains.size() >= kGainMean) {
      double mean = 0.0;
      for (size_t index = gains.size() - kGainMean; index < gains.size(); ++index) {
        mean += gains[index] / kGainMean;
      }
      // The Costas slope goes with the square of gain times amplitude
      const bool inside = std::fabs((mean / expected) * (mean / expected) - 1.0) <= tolerance;
      ever_inside |= inside;
      if (!inside) last_outside = milliseconds_between(link, back, bench.cycle());
    }
    bench.run(link.cycles(kGainProbeMs));
  }
  std::string trace;
  for (size_t index = 0; index < gains.size(); index += 8) {
    char text[32];
    std::snprintf(text, sizeof text, " %.1f:%.3f", milliseconds_between(link, back, times[index]),
                  (gains[index] / expected) * (gains[index] / expected));
    trace += text;
  }
  Report::get().note("loop gain over its value before the switch, ms after the switch:%s",
                     trace.c_str());
  Report::get().note("loop gain within %.0f %% from %.2f ms after the switch (limit %.1f ms)",
                     100.0 * tolerance, last_outside, recovery_limit_ms);
  CHECK(ever_inside && last_outside <= recovery_limit_ms,
        "loop gain not within %.0f %% of its value before the switch by %.1f ms (arm gain %.4f "
        "expected, last outside at %.2f ms)", 100.0 * tolerance, recovery_limit_ms,
        expected / 4096.0, last_outside);

  // STATE AND SYMBOLS
  const bool reached = link.run_until(APD_STATE_DATA_VALID, link.cycles(link_number("recovery_ms",
                                                                                    500.0)));
  std::string path;
  for (size_t index = first_change; index < link.changes().size(); ++index) {
    path += std::string(" ") + state_name(link.changes()[index].state);
  }
  Report::get().note("states after the switch:%s, %u dropouts", path.empty() ? " none" : path.c_str(),
                     link.dropouts() - dropouts_before);
  if (!CHECK(reached, "DATA_VALID not reached again after the switch (state %s)",
             state_name(link.state()))) {
    chain.print_status();
    return;
  }
  check_noisy_symbols(link, static_cast<size_t>(link_number("symbols", 5000)), "after the switch");
}

// RELAY SWITCH

void test_relay_switch(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(setup.ready_probability);
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  const uint64_t collect_budget = static_cast<uint64_t>(700 * symbol_cycles * 2);
  const double jump = link_number("code_jump", 311.5);
  const double gap_ms = link_number("gap_ms", 2.0);

  if (!start_link(link, setup, true, link.cycles(link_number("acquire_ms", 1500.0)))) return;
  if (!chain.collect_checked(200, collect_budget, "before the switch")) return;
  chain.check_symbols(0, chain.decisions().size(), "before the switch");

  // SWITCH TO ANOTHER RELAY
  Recovery result;
  const size_t first_change = link.changes().size();
  const uint32_t dropouts_before = link.dropouts();
  result.fade_start = bench.cycle();
  bench.generator().set_signal(false);
  bench.run(link.cycles(gap_ms));
  bench.generator().step_code(jump);
  bench.generator().step_phase(link_number("phase_rad", 1.3));
  bench.generator().set_signal(true);
  result.fade_end = bench.cycle();
  Report::get().note("relay switch at %.3f ms: %.1f ms gap, code %.2f chips later",
                     link.milliseconds(result.fade_start), gap_ms, jump);
  watch_recovery(link, result, first_change, link.cycles(link_number("recovery_ms", 1500.0)));
  result.dropouts = link.dropouts() - dropouts_before;
  Report::get().note("after the switch: states%s, %u dropouts, DATA_VALID %s", result.path.c_str(),
                     result.dropouts, result.recovered ? "reached" : "not reached");

  // A fast pass starts, cannot verify at the old code phase and hands over to a search
  CHECK(result.left, "the switch caused no dropout");
  CHECK(result.first_below == APD_STATE_PN_VERIFY || result.first_below == APD_STATE_CARRIER_SWEEP,
        "the first state after the dropout was %s, not the start of a fast pass",
        state_name(result.first_below));
  CHECK(result.searched, "no fallback to PN_SEARCH after the fast pass");
  if (!CHECK(result.recovered, "DATA_VALID not reached again after the relay switch")) {
    chain.print_status();
    return;
  }
  Report::get().note("DATA_VALID %.3f ms after the switch", result.recovery_ms);
  chain.forget_beats();
  if (!chain.collect_checked(500, collect_budget, "after the switch")) return;
  chain.check_symbols(20, chain.decisions().size(), "after the switch");
}

}  // namespace apd
