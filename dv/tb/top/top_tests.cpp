#include "top_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "chain_driver.h"
#include "expect.h"
#include "profiles.h"
#include "registers.h"
#include "top_bench.h"

namespace apd {

namespace {

// Prints the simulation speed however the test ends
struct SpeedGuard {
  explicit SpeedGuard(const TopBench& bench) : bench(bench) {}
  ~SpeedGuard() { bench.print_speed(); }
  const TopBench& bench;
};

double milliseconds(const TopBench& bench, const TestSetup& setup) {
  return bench.cycle() / setup.signal.sample_rate * 1e3;
}

// The carrier loop must hold the stimulus Doppler at the NCO
void check_doppler(TopBench& bench, ChainDriver& chain, const TestSetup& setup) {
  // The word carries the proportional path, so a single reading is noisy.
  // We average 64 snapshots over about 0.2 ms instead.
  const double rate = setup.signal.sample_rate;
  const int readings = 64;
  double sum = 0.0, square = 0.0, expected = 0.0;
  for (int reading = 0; reading < readings; ++reading) {
    const double error = nco_frequency(chain.doppler_word(), rate) - bench.generator().doppler_now();
    sum += error;
    square += error * error;
    expected += bench.generator().doppler_now();
    bench.run(997);
  }
  const double mean = sum / readings;
  const double spread = std::sqrt(std::max(0.0, square / readings - mean * mean));
  expected /= readings;
  Report::get().note("carrier Doppler word: mean error %.1f Hz, rms spread %.1f Hz over %d "
                     "snapshots, stimulus %.1f Hz (word %lld)",
                     mean, spread, readings, expected,
                     static_cast<long long>(nco_word(expected, rate)));
  CHECK(std::fabs(mean) < 50.0, "carrier Doppler word is %.1f Hz off the stimulus on average",
        mean);
}

// SYMBOL_COUNT counts every symbol written to the FIFO, so with the sink
// stalled it equals the beats taken plus the FIFO level
void check_symbol_count(TopBench& bench) {
  bench.axis().stall(true);
  bench.run(4);
  uint32_t count = 0, level = 0;
  for (int attempt = 0; attempt < 4; ++attempt) {
    count = bench.read(APD_SYMBOL_COUNT);
    level = APD_GET(bench.read(APD_FIFO_STATUS), APD_FIFO_STATUS_LEVEL);
    if (bench.read(APD_SYMBOL_COUNT) == count) break;
  }
  const size_t taken = bench.axis().beats().size();
  Report::get().note("SYMBOL_COUNT %u, beats taken %zu, FIFO level %u", count, taken, level);
  CHECK(count == taken + level, "SYMBOL_COUNT %u differs from %zu beats taken plus level %u", count,
        taken, level);
  bench.axis().stall(false);
}

}  // namespace

bool bring_up(TopBench& bench, ChainDriver& chain, const TestSetup& setup, uint64_t budget) {
  if (!chain.program()) return false;
  chain.clear_causes();
  chain.enable(true);
  const bool reached = chain.wait_for_state(APD_STATE_DATA_VALID, budget);
  CHECK(reached, "DATA_VALID not reached within %llu cycles (state %s)",
        static_cast<unsigned long long>(budget), state_name(chain.state()));
  if (reached) {
    Report::get().note("DATA_VALID reached after %.3f ms", milliseconds(bench, setup));
  }
  return reached;
}

bool load_setup(const Plusargs& args, const std::string& cases, uint64_t seed, TestSetup& setup,
                std::string& error) {
  setup.name = args.text("seed", "");
  setup.seed = seed;

  CaseFile code(cases + "/" + args.text("code", "gold1023") + ".txt");
  if (!code.ok()) {
    error = "code case file " + code.path() + " not found";
    return false;
  }
  if (!setup.code.load(code, error)) return false;

  CaseFile signal(cases + "/" + args.text("signal", "chain_60dbhz") + ".txt");
  if (!signal.ok()) {
    error = "signal case file " + signal.path() + " not found";
    return false;
  }
  if (!setup.signal.load(signal, error)) return false;

  setup.profile = args.text("profile", "strong_signal");
  if (!settings_profile(setup.profile)) {
    error = "unknown settings profile '" + setup.profile + "'";
    return false;
  }
  setup.registers.load(cases + "/" + args.text("registers", "design_point_60dbhz") + ".txt");
  if (!setup.registers.ok()) {
    error = "register case file " + setup.registers.path() + " not found";
    return false;
  }

  setup.max_cycles = static_cast<uint64_t>(args.number("max_cycles", 80e6));
  setup.symbols = static_cast<size_t>(args.integer("symbols", 2000));
  setup.ready_probability = args.number("ready", 0.5);
  setup.verbose = args.has("verbose");
  setup.max_symbol_errors = args.integer("max_errors", -1);

  // TRACKING RUNS
  setup.if_offset = args.number("if_offset", 0.0);
  setup.measure_cn0 = args.number("measure_cn0", 0.0);
  setup.settle_symbols = static_cast<size_t>(args.integer("settle_symbols", 1000));
  setup.fade_seconds = args.number("fade_ms", 0.0) * 1e-3;
  if (args.has("track_registers")) {
    setup.track_registers.load(cases + "/" + args.text("track_registers") + ".txt");
    if (!setup.track_registers.ok()) {
      error = "register case file " + setup.track_registers.path() + " not found";
      return false;
    }
  }
  return true;
}

void test_chain(VerilatedContext* context, const TestSetup& setup, bool overflow) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  chain.set_verbose(setup.verbose);
  bench.axis().set_ready_probability(setup.ready_probability);

  bench.hardware_reset(20);
  bench.run(8);
  if (!bring_up(bench, chain, setup, setup.max_cycles)) return;
  check_doppler(bench, chain, setup);

  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  const uint64_t budget = static_cast<uint64_t>((setup.symbols + 200) * symbol_cycles * 1.5);

  if (!overflow) {
    // LIGHT BACKPRESSURE
    if (!chain.collect_checked(setup.symbols, budget, "light backpressure")) return;
    chain.check_symbols(0, chain.decisions().size(), "light backpressure");
    CHECK_EQ(bench.read(APD_OVERFLOW_COUNT), 0u, "OVERFLOW_COUNT under light backpressure");
    CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_OVERFLOW) == 0,
          "IRQ_STATUS.OVERFLOW set under light backpressure");
    check_doppler(bench, chain, setup);
  } else {
    // CLEAN LEAD-IN, HEAVY BACKPRESSURE, CLEAN TAIL
    const size_t lead = 300;
    const size_t tail = 700;
    if (!chain.collect_checked(lead, budget, "lead-in")) return;
    const uint32_t overflow_before = bench.read(APD_OVERFLOW_COUNT);

    // A sink that takes one beat per 3000 cycles on average drains at half
    // the symbol rate
    bench.axis().set_ready_probability(1.0 / 3000.0);
    bench.run(static_cast<uint64_t>(400 * symbol_cycles));
    bench.axis().set_ready_probability(setup.ready_probability);
    if (!chain.collect_checked(tail, budget, "tail")) return;

    const std::vector<uint8_t>& received = chain.decisions();
    const Alignment first = chain.align(0, 64);
    const Alignment last = chain.align(received.size() - 64, 64);
    CHECK(first.found && last.found,
          "alignment of the first or last 64 soft symbols failed (best %zu and %zu of 64 agree)",
          first.agree, last.agree);
    if (!first.found || !last.found) {
      chain.print_timing(0, received.size(), last);
      return;
    }
    CHECK(first.inverted == last.inverted, "Costas sign changed during the run");
    const int64_t dropped = last.offset - first.offset;
    const uint32_t counted = bench.read(APD_OVERFLOW_COUNT) - overflow_before;
    Report::get().note("overflow: %zu soft symbols taken, %lld sent symbols skipped, "
                       "OVERFLOW_COUNT moved by %u",
                       received.size(), static_cast<long long>(dropped), counted);
    CHECK(dropped > 0, "heavy backpressure dropped no symbol");
    CHECK(static_cast<int64_t>(counted) == dropped,
          "OVERFLOW_COUNT moved by %u, the stream skipped %lld sent symbols", counted,
          static_cast<long long>(dropped));
    CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_OVERFLOW) != 0,
          "IRQ_STATUS.OVERFLOW not set after overflow");
    // Every symbol must be a sent one, in order, with exactly the counted
    // ones missing and no more errors than the channel explains
    const size_t errors = errors_with_deletions(received, bench.generator().symbols(),
                                                first.offset, static_cast<size_t>(dropped),
                                                first.inverted);
    const SignalConfig& signal = bench.generator().config();
    const double mean =
        bpsk_symbol_error(es_n0_db(signal.cn0_dbhz, signal.symbol_rate) - 0.3) * received.size();
    const size_t allowed = poisson_quantile(mean, 0.999);
    Report::get().note("overflow: best in-order match of all %zu soft symbols with %lld skips has "
                       "%zu errors, %zu allowed",
                       received.size(), static_cast<long long>(dropped), errors, allowed);
    CHECK(errors <= allowed,
          "soft symbols are not the sent symbols in order with %lld skipped (%zu errors)",
          static_cast<long long>(dropped), errors);
    chain.check_symbols(0, lead, "lead-in");
    chain.check_symbols(received.size() - tail / 2, received.size(), "tail");
  }

  check_symbol_count(bench);
  CHECK(bench.axis().valid_dropped() == 0,
        "TVALID dropped %llu times before a beat was taken, first in cycle %llu",
        static_cast<unsigned long long>(bench.axis().valid_dropped()),
        static_cast<unsigned long long>(bench.axis().first_drop_cycle()));
  CHECK(bench.axis().data_changed() == 0, "TDATA changed %llu times while a beat was waiting",
        static_cast<unsigned long long>(bench.axis().data_changed()));
  Report::get().note("ADC clipped %llu of %llu samples",
                     static_cast<unsigned long long>(bench.generator().clipped()),
                     static_cast<unsigned long long>(bench.cycle()));
}

}  // namespace apd
