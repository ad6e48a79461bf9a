#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "expect.h"
#include "link_common.h"

namespace apd {

namespace {

constexpr uint64_t kTimeoutUnit = 1ull << 16;  // cycles per timeout field LSB
constexpr uint32_t kAgcTimeout = 2;
constexpr uint32_t kSymsyncTimeout = 4;
constexpr unsigned kTimeoutsWatched = 4;

// Runs until irq rises, clears the cause and returns the cycle irq was first seen high
bool next_interrupt(TopBench& bench, uint32_t cause, uint64_t budget, uint64_t& cycle) {
  const uint64_t stop = bench.cycle() + budget;
  while (bench.cycle() < stop) {
    bench.tick();
    if (bench.dut().irq) {
      cycle = bench.cycle();
      bench.write(APD_IRQ_STATUS, cause);
      return true;
    }
  }
  return false;
}

// Spacing of successive same-state timeouts, which restart the timer on entry
void check_spacing(const std::vector<uint64_t>& cycles, uint64_t expected, const char* label) {
  for (size_t index = 1; index < cycles.size(); ++index) {
    const uint64_t spacing = cycles[index] - cycles[index - 1];
    Report::get().note("%s timeout %zu follows the previous one by %llu cycles", label, index,
                       static_cast<unsigned long long>(spacing));
    CHECK(spacing == expected, "%s timeouts %zu cycles apart, expected %llu", label,
          static_cast<size_t>(spacing), static_cast<unsigned long long>(expected));
  }
}

bool near_integer(double value, double tolerance) {
  return std::fabs(value - std::nearbyint(value)) < tolerance;
}

}  // namespace

void test_unmodulated(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(1.0);
  CHECK(setup.signal.data_mode == DataMode::none, "signal case must carry no data");

  // SAME-STATE TIMEOUT IN AGC_SETTLE
  // With the VGA frozen at its lowest word the digital gain saturates short of agc_ref, so the
  // front end never settles and AGC_SETTLE times out into itself again and again.
  bench.hardware_reset(20);
  bench.run(8);
  if (!chain.program()) return;
  const std::map<uint32_t, uint32_t> words = chain.design_words();
  link.write_field(APD_FE_VGA, APD_FE_VGA_VGA_FREEZE_MASK, 1);
  link.write_field(APD_FE_VGA, APD_FE_VGA_VGA_INIT_MASK, 0);
  link.write_field(APD_SUP_TIMEOUT0, APD_SUP_TIMEOUT0_TIMEOUT_AGC_MASK, kAgcTimeout);
  CHECK(link.apply(), "apply in IDLE refused");
  chain.clear_causes();
  bench.write(APD_IRQ_ENABLE, APD_IRQ_TIMEOUT);
  chain.enable(true);
  const uint64_t enabled = bench.cycle();

  std::vector<uint64_t> agc_timeouts;
  uint64_t seen = 0;
  uint32_t vga_moved = 0;
  while (agc_timeouts.size() < kTimeoutsWatched &&
         next_interrupt(bench, APD_IRQ_TIMEOUT, 2 * kAgcTimeout * kTimeoutUnit, seen)) {
    agc_timeouts.push_back(seen);
    vga_moved += bench.dut().vga_gain != 0 ? 1 : 0;
    CHECK(link.poll() == APD_STATE_AGC_SETTLE, "state %s after an AGC_SETTLE timeout",
          state_name(link.state()));
  }
  CHECK(agc_timeouts.size() == kTimeoutsWatched, "only %zu AGC_SETTLE timeouts seen",
        agc_timeouts.size());
  if (!agc_timeouts.empty()) {
    Report::get().note("first AGC_SETTLE timeout on irq %llu cycles after the enable write",
                       static_cast<unsigned long long>(agc_timeouts[0] - enabled));
    CHECK(agc_timeouts[0] - enabled >= kAgcTimeout * kTimeoutUnit &&
              agc_timeouts[0] - enabled <= kAgcTimeout * kTimeoutUnit + 6,
          "first AGC_SETTLE timeout %llu cycles after the enable",
          static_cast<unsigned long long>(agc_timeouts[0] - enabled));
  }
  check_spacing(agc_timeouts, kAgcTimeout * kTimeoutUnit, "AGC_SETTLE");
  CHECK(vga_moved == 0, "vga_gain left the frozen word 0");
  CHECK_EQ(link.timeouts(), static_cast<uint32_t>(agc_timeouts.size()),
           "DROPOUT_COUNT.TIMEOUTS after the AGC_SETTLE timeouts");

  // SPREAD CARRIER WITHOUT DATA
  chain.enable(false);
  bench.run(4);
  CHECK(link.poll() == APD_STATE_IDLE, "state %s after the disable", state_name(link.state()));
  for (const auto& entry : words) bench.write(entry.first, entry.second);
  link.write_field(APD_SUP_TIMEOUT2, APD_SUP_TIMEOUT2_TIMEOUT_SYMSYNC_MASK, kSymsyncTimeout);
  CHECK(link.apply(), "apply in IDLE refused");
  bench.write(APD_CTRL, APD_CTRL_COUNT_CLEAR_MASK);
  chain.clear_causes();
  bench.write(APD_IRQ_ENABLE, 0);
  chain.enable(true);

  const size_t first_change = link.changes().size();
  if (!CHECK(link.run_until(APD_STATE_SYMBOL_SYNC, link.cycles(60.0)),
             "SYMBOL_SYNC not reached with an unmodulated carrier (state %s)",
             state_name(link.state()))) {
    chain.print_status();
    return;
  }
  const uint64_t symsync_entry = link.changes().back().cycle;
  Report::get().note("SYMBOL_SYNC reached at %.3f ms", link.now_ms());
  CHECK(link.visited(APD_STATE_CODE_PULLIN, first_change) &&
            link.visited(APD_STATE_CARRIER_TRACK, first_change),
        "sequence to SYMBOL_SYNC skipped CODE_PULLIN or CARRIER_TRACK");

  // REPEATED SYMBOL_SYNC TIMEOUTS
  const uint32_t dropouts_before = link.dropouts();
  const uint32_t timeouts_before = link.timeouts();
  chain.clear_causes();
  bench.write(APD_IRQ_ENABLE, APD_IRQ_TIMEOUT);
  std::vector<uint64_t> symsync_timeouts;
  uint32_t lock_missing = 0, wrong_state = 0;
  while (symsync_timeouts.size() < kTimeoutsWatched &&
         next_interrupt(bench, APD_IRQ_TIMEOUT, 2 * kSymsyncTimeout * kTimeoutUnit, seen)) {
    symsync_timeouts.push_back(seen);
    const uint32_t events = link.events();
    const uint32_t state = bench.read(APD_RX_STATE);
    const uint32_t locks = APD_RX_EVENTS_PN_LOCK_MASK | APD_RX_EVENTS_CARRIER_LOCK_MASK;
    lock_missing += (events & locks) != locks ? 1 : 0;
    wrong_state += APD_GET(state, APD_RX_STATE_STATE) != APD_STATE_SYMBOL_SYNC ? 1 : 0;
    CHECK(APD_GET(state, APD_RX_STATE_NO_TRANSITION) == 1,
          "RX_STATE.NO_TRANSITION clear after a SYMBOL_SYNC timeout");
  }
  CHECK(symsync_timeouts.size() == kTimeoutsWatched, "only %zu SYMBOL_SYNC timeouts seen",
        symsync_timeouts.size());
  if (!symsync_timeouts.empty()) {
    Report::get().note("first SYMBOL_SYNC timeout on irq %llu cycles after the state was seen",
                       static_cast<unsigned long long>(symsync_timeouts[0] - symsync_entry));
  }
  check_spacing(symsync_timeouts, kSymsyncTimeout * kTimeoutUnit, "SYMBOL_SYNC");
  CHECK(lock_missing == 0, "PN or carrier lock missing at %u of the SYMBOL_SYNC timeouts",
        lock_missing);
  CHECK(wrong_state == 0, "state left SYMBOL_SYNC at %u of the timeouts", wrong_state);
  CHECK_EQ(link.dropouts(), dropouts_before, "DROPOUT_COUNT.DROPOUTS while timing out");
  CHECK_EQ(link.timeouts() - timeouts_before, static_cast<uint32_t>(symsync_timeouts.size()),
           "timeouts counted in SYMBOL_SYNC");

  const uint32_t causes = bench.read(APD_IRQ_STATUS);
  CHECK(causes & APD_IRQ_NO_TRANSITION, "IRQ_STATUS.NO_TRANSITION not set");
  CHECK((causes & (APD_IRQ_DATA_VALID | APD_IRQ_DROPOUT | APD_IRQ_PN_LOCK |
                   APD_IRQ_CARRIER_LOCK)) == 0,
        "IRQ_STATUS 0x%03x shows a lock change, dropout or DATA_VALID", causes);
  CHECK(!link.visited(APD_STATE_DATA_VALID), "DATA_VALID reached without data");
  CHECK(bench.axis().beats().empty(), "%zu soft symbols left on the stream",
        bench.axis().beats().size());
  CHECK_EQ(bench.read(APD_SYMBOL_COUNT), 0u, "SYMBOL_COUNT without data");
}

void test_plain_tone(VerilatedContext* context, const TestSetup& setup) {
  // An all-zero code leaves the carrier unspread
  const std::vector<uint8_t> flat(setup.code.period, 0);
  TopBench bench(context, setup.signal, flat, setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  CHECK(setup.signal.data_mode == DataMode::none, "signal case must carry no data");

  bench.hardware_reset(20);
  bench.run(8);
  if (!chain.program()) return;
  chain.clear_causes();
  chain.enable(true);

  const uint32_t dwell_target = static_cast<uint32_t>(link_number("dwells", 30));
  uint32_t dwells = 0, detections = 0, restarts = 0, pn_lock_seen = 0;
  while (dwells < dwell_target && bench.cycle() < setup.max_cycles - 100000) {
    link.hold(link.cycles(0.5), APD_STATE_IDLE, APD_STATE_PN_VERIFY);
    if (!CHECK(link.state() <= APD_STATE_PN_VERIFY, "a plain tone took the receiver to %s",
               state_name(link.state()))) {
      break;
    }
    pn_lock_seen += (link.events() & APD_RX_EVENTS_PN_LOCK_MASK) ? 1 : 0;
    bench.write(APD_CTRL, chain.control() | APD_CTRL_SNAPSHOT_MASK);
    const uint32_t counts = bench.read(APD_ACQ_COUNTS);
    dwells = APD_GET(counts, APD_ACQ_COUNTS_DWELLS);
    detections = APD_GET(counts, APD_ACQ_COUNTS_DETECTIONS);
    restarts = APD_GET(bench.read(APD_ACQ_RESTARTS), APD_ACQ_RESTARTS_COUNT);
  }
  const uint32_t causes = bench.read(APD_IRQ_STATUS);
  Report::get().note("plain tone at %.1f dB-Hz: %u dwells, %u detections, %u search restarts, "
                     "IRQ_STATUS 0x%03x",
                     setup.signal.cn0_dbhz, dwells, detections, restarts, causes);
  // Every search dwell but the training dwell after the enable ends a one-bin, one-block search
  if (detections == 0) {
    CHECK(restarts + 1 == dwells, "%u search restarts after %u dwells without a detection",
          restarts, dwells);
  }
  CHECK(dwells >= dwell_target, "only %u of %u dwells ran", dwells, dwell_target);
  CHECK(pn_lock_seen == 0, "RX_EVENTS.PN_LOCK seen in %u polls", pn_lock_seen);
  CHECK((causes & APD_IRQ_PN_LOCK) == 0, "IRQ_STATUS.PN_LOCK set by a plain tone");
  CHECK(causes & APD_IRQ_SEARCH_WRAP, "search never wrapped");
  CHECK(!link.visited(APD_STATE_CODE_PULLIN), "a plain tone passed verification");
}

void test_dropout(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(setup.ready_probability);
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  const uint64_t collect_budget = static_cast<uint64_t>(500 * symbol_cycles * 2);
  const double fades_ms[] = {link_number("fade_short_ms", 2.0),
                             link_number("fade_long_ms", 12.0)};

  if (!link.bring_up(link.cycles(40.0))) return;
  if (!chain.collect_checked(300, collect_budget, "before the fades")) return;
  chain.check_symbols(0, chain.decisions().size(), "before the fades");

  for (const double fade_ms : fades_ms) {
    // FADE
    const uint32_t dropouts_before = link.dropouts();
    const size_t changes_before = link.changes().size();
    const uint64_t fade_start = bench.cycle();
    bench.generator().set_signal(false);
    link.hold(link.cycles(fade_ms), APD_STATE_IDLE, APD_STATE_DATA_VALID);
    bench.generator().set_signal(true);
    const uint64_t fade_end = bench.cycle();

    // RECOVERY
    bool left = link.state() != APD_STATE_DATA_VALID;
    const bool recovered = link.run_until(APD_STATE_DATA_VALID, link.cycles(60.0), 256);
    left |= link.changes().size() != changes_before;
    const uint32_t dropouts = link.dropouts() - dropouts_before;
    std::string path;
    for (size_t index = changes_before; index < link.changes().size(); ++index) {
      path += std::string(" ") + state_name(link.changes()[index].state);
    }
    const uint64_t back = recovered ? link.changes().back().cycle : bench.cycle();
    const double recovery_ms = left ? link.milliseconds(back - fade_end) : 0.0;
    Report::get().note("fade of %.1f ms: %u dropouts, states%s, DATA_VALID %.3f ms after the end "
                       "of the fade",
                       link.milliseconds(fade_end - fade_start), dropouts,
                       path.empty() ? " unchanged" : path.c_str(), recovery_ms);
    if (!CHECK(recovered, "DATA_VALID not reached again within 60 ms of a %.1f ms fade",
               fade_ms)) {
      chain.print_status();
      return;
    }
    CHECK(!left || dropouts > 0, "DATA_VALID left with no dropout counted");
    // Hold-in, the carrier lock dump and the symbol lock all fail within a few milliseconds
    // of a total fade, so a fade longer than twice the dropout window must end DATA_VALID.
    const uint32_t dropout_cfg = bench.read(APD_SUP_DROPOUT + APD_ACTIVE_OFFSET);
    const double strobes = (APD_GET(dropout_cfg, APD_SUP_DROPOUT_DROPOUT_COUNT) + 1.0) *
                           APD_GET(dropout_cfg, APD_SUP_DROPOUT_EVAL_LEN);
    const double window_ms =
        2.0 * strobes / (2.0 * setup.signal.symbol_rate) * 1e3;
    if (fade_ms > window_ms) {
      CHECK(left && dropouts > 0, "a %.1f ms fade ended with no dropout", fade_ms);
    }

    // DATA AFTER RECOVERY
    chain.forget_beats();
    if (!chain.collect_checked(300, collect_budget, "after a fade")) return;
    chain.check_symbols(20, chain.decisions().size(), "after a fade");
  }
}

void test_phase_steps(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(1.0);
  const std::vector<PhaseStep>& steps = setup.signal.phase_steps;
  if (!CHECK(!steps.empty(), "signal case has no phase step")) return;
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;

  if (!link.bring_up(link.cycles(steps.front().time * 1e3 - 3.0))) return;

  bool inverted = false;
  bool have_sign = false;
  const double settle_ms = link_number("step_settle_ms", 2.0);
  for (size_t index = 0; index <= steps.size(); ++index) {
    const double stop_ms =
        index < steps.size() ? steps[index].time * 1e3 : steps.back().time * 1e3 + 10.0;

    // SYMBOLS BETWEEN STEPS
    const uint32_t dropouts_before = link.dropouts();
    const size_t changes_before = link.changes().size();
    chain.forget_beats();
    const uint64_t stop = link.cycles(stop_ms);
    std::string metrics;
    while (bench.cycle() + link.cycles(1.0) <= stop) {
      if (!link.hold(link.cycles(1.0), APD_STATE_DATA_VALID, APD_STATE_DATA_VALID)) break;
      bench.write(APD_CTRL, chain.control() | APD_CTRL_SNAPSHOT_MASK);
      const int16_t metric =
          static_cast<int16_t>(APD_GET(bench.read(APD_CR_LOCK), APD_CR_LOCK_METRIC));
      char text[16];
      std::snprintf(text, sizeof text, " %.2f", metric / 32768.0);
      metrics += text;
    }
    if (stop > bench.cycle()) {
      link.hold(stop - bench.cycle(), APD_STATE_DATA_VALID, APD_STATE_DATA_VALID);
    }
    Report::get().note("carrier lock metric at 1 ms intervals:%s", metrics.c_str());
    const bool held = link.changes().size() == changes_before &&
                      link.state() == APD_STATE_DATA_VALID;
    const size_t skip = static_cast<size_t>(link.cycles(settle_ms) / symbol_cycles);
    const size_t count = chain.decisions().size();
    if (index > 0) {
      const PhaseStep& step = steps[index - 1];
      const double degrees = step.radians * 180.0 / M_PI;
      const double wrapped = std::fabs(std::remainder(step.radians, 2.0 * M_PI));
      const bool half_turn = std::fabs(wrapped - M_PI) < 1e-6;
      Report::get().note("phase step of %.1f deg at %.1f ms: %s, %u dropouts", degrees,
                         step.time * 1e3, held ? "DATA_VALID held" : "DATA_VALID left",
                         link.dropouts() - dropouts_before);
      // The Costas detector works on twice the phase, so a half turn leaves the loop
      // untouched and only inverts the data. A step of at most 45 degrees is corrected in
      // about a millisecond, well inside one carrier lock dump.
      if (half_turn || wrapped <= M_PI / 4 + 1e-6) {
        CHECK(held, "a %.1f deg phase step took the receiver out of DATA_VALID", degrees);
      }
      if (!held) {
        CHECK(link.run_until(APD_STATE_DATA_VALID, link.cycles(60.0)),
              "DATA_VALID not reached again after a %.1f deg phase step", degrees);
        continue;
      }
      if (count < skip + 200) continue;

      // First window from the step on whose symbols line up with the sent data again
      size_t settled = 0;
      Alignment alignment;
      while (settled + 64 <= count) {
        alignment = chain.align(settled, 64);
        if (alignment.found) break;
        settled += 50;
      }
      const double settled_ms = link.milliseconds(static_cast<uint64_t>(settled * symbol_cycles));
      Report::get().note("data lines up again %.2f ms after the %.1f deg step", settled_ms,
                         degrees);
      if (!CHECK(alignment.found, "no alignment after the %.1f deg step", degrees)) continue;
      if (half_turn || wrapped <= M_PI / 4 + 1e-6) {
        CHECK(settled <= skip, "data lined up only %.2f ms after the %.1f deg step", settled_ms,
              degrees);
      }
      if (have_sign && half_turn) {
        CHECK(alignment.inverted != inverted, "a half-turn phase step left the data sign as it "
              "was");
      }
      inverted = alignment.inverted;
      have_sign = true;
      chain.check_symbols(std::max(settled, skip), count, "after a phase step");
    } else if (count > 200) {
      const Alignment alignment = chain.align(20, 64);
      have_sign = alignment.found;
      inverted = alignment.inverted;
      chain.check_symbols(20, count, "before the phase steps");
    }
  }
}

void test_unaligned_data(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(setup.ready_probability);

  // The stimulus must put symbol edges off the chip grid and off the code period
  const double chips_per_symbol = setup.signal.chip_rate / setup.signal.symbol_rate;
  const double symbols_per_period = setup.code.period / chips_per_symbol;
  Report::get().note("%.4f chips per symbol, %.4f symbols per code period", chips_per_symbol,
                     symbols_per_period);
  CHECK(!near_integer(chips_per_symbol, 0.1) && !near_integer(symbols_per_period, 0.1),
        "symbol edges line up with the chips or the code period");

  if (!link.bring_up(link.cycles(40.0))) return;
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  const uint64_t budget = static_cast<uint64_t>((setup.symbols + 200) * symbol_cycles * 1.5);
  if (!chain.collect_checked(setup.symbols, budget, "unaligned data")) return;
  chain.check_symbols(0, chain.decisions().size(), "unaligned data");
  CHECK_EQ(bench.read(APD_OVERFLOW_COUNT), 0u, "OVERFLOW_COUNT");
}

}  // namespace apd
