#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "expect.h"
#include "link_common.h"

namespace apd {

namespace {

constexpr unsigned kTickLatency = 3;  // pin edge to IRQ_STATUS and irq

// irq must equal the OR of IRQ_STATUS and IRQ_ENABLE as they read in the same cycle. The pin
// is sampled in the cycle that becomes the setup cycle of the read.
uint32_t read_causes(TopBench& bench, uint32_t enable, uint32_t& irq_mismatch) {
  const bool irq = bench.dut().irq != 0;
  const uint32_t causes = bench.read(APD_IRQ_STATUS);
  if (irq != ((causes & enable) != 0)) ++irq_mismatch;
  return causes;
}

// Status snapshot registers that move in DATA_VALID
std::vector<uint32_t> snapshot_words(TopBench& bench) {
  std::vector<uint32_t> words;
  for (const StatusRegister& reg : status_registers()) words.push_back(bench.read(reg.address));
  return words;
}

std::map<uint32_t, uint32_t> active_set(TopBench& bench) {
  std::map<uint32_t, uint32_t> words;
  for (const ConfigRegister& reg : config_registers()) {
    words[reg.address] = bench.read(reg.address + APD_ACTIVE_OFFSET);
  }
  return words;
}

struct StructuralChange {
  const char* name;
  uint32_t address;
  uint32_t mask;
};

const StructuralChange kStructural[] = {
    {"ACQ_SEGMENT.DWELL_LEN", APD_ACQ_SEGMENT, APD_ACQ_SEGMENT_DWELL_LEN_MASK},
    {"CG_PERIOD.PERIOD", APD_CG_PERIOD, APD_CG_PERIOD_PERIOD_MASK},
    {"ACQ_VERIFY.VERIFY_B", APD_ACQ_VERIFY, APD_ACQ_VERIFY_VERIFY_B_MASK},
    {"SS_HSYM_RATE.HSYM_RATE", APD_SS_HSYM_RATE, APD_SS_HSYM_RATE_HSYM_RATE_MASK},
    {"CG_LFSR1_INIT.LFSR1_INIT", APD_CG_LFSR1_INIT, APD_CG_LFSR1_INIT_LFSR1_INIT_MASK},
    {"ACQ_SEGMENT.SEG_LEN", APD_ACQ_SEGMENT, APD_ACQ_SEGMENT_SEG_LEN_MASK},
    {"CG_CHIP_RATE_LO.CHIP_RATE_LO", APD_CG_CHIP_RATE_LO, APD_CG_CHIP_RATE_LO_CHIP_RATE_LO_MASK},
};

// An apply with a structural field changed outside IDLE must copy nothing, not even the
// run-time field written with it
bool refused_apply(Link& link, const StructuralChange& change) {
  TopBench& bench = link.bench();
  const std::map<uint32_t, uint32_t> before = active_set(bench);
  const uint32_t structural_old = before.at(change.address);
  const uint32_t field = field_get(structural_old, change.mask);
  const uint32_t structural_new = field_put(structural_old, change.mask, field ^ 1u);
  const uint32_t runtime_old = before.at(APD_CR_SWEEP_STEP);
  const uint32_t runtime_new = runtime_old + 1;

  bench.write(change.address, structural_new);
  bench.write(APD_CR_SWEEP_STEP, runtime_new);
  bench.write(APD_IRQ_STATUS, APD_IRQ_APPLY_ERROR);
  const unsigned state_before = link.poll();
  const bool accepted = link.apply();
  const unsigned state_after = link.poll();
  const std::map<uint32_t, uint32_t> after = active_set(bench);

  size_t copied = 0;
  for (const auto& entry : before) copied += after.at(entry.first) != entry.second ? 1 : 0;
  Report::get().note("apply of %s in %s: %s, %zu active registers changed", change.name,
                     state_name(state_before), accepted ? "accepted" : "refused", copied);
  CHECK(state_before != APD_STATE_IDLE && state_before == state_after,
        "state moved from %s to %s around the apply", state_name(state_before),
        state_name(state_after));
  CHECK(!accepted, "apply of %s accepted in %s", change.name, state_name(state_before));
  CHECK(copied == 0, "refused apply in %s changed %zu active registers",
        state_name(state_before), copied);
  CHECK_EQ(bench.read(change.address), structural_new, "shadow keeps the refused value");
  CHECK_EQ(bench.read(APD_CR_SWEEP_STEP), runtime_new, "shadow keeps the run-time value");

  // Restoring the shadow makes the same apply legal again
  bench.write(change.address, structural_old);
  bench.write(APD_CR_SWEEP_STEP, runtime_old);
  bench.write(APD_IRQ_STATUS, APD_IRQ_APPLY_ERROR);
  CHECK(link.apply(), "apply of an unchanged structural set refused in %s",
        state_name(link.state()));
  return !accepted && copied == 0;
}

uint32_t snapshot_read(TopBench& bench, uint32_t control, uint32_t address) {
  bench.write(APD_CTRL, control | APD_CTRL_SNAPSHOT_MASK);
  return bench.read(address);
}

uint32_t expected_threshold(uint32_t multiplier, uint32_t floor) {
  const uint64_t product = (static_cast<uint64_t>(multiplier) * floor) >> 16;
  return product > 0xffffffffull ? 0xffffffffu : static_cast<uint32_t>(product);
}

// Waits for the dwell counter to move and returns its new value
uint32_t next_dwell(TopBench& bench, uint32_t control, uint64_t budget) {
  const uint32_t start = APD_GET(snapshot_read(bench, control, APD_ACQ_COUNTS),
                                 APD_ACQ_COUNTS_DWELLS);
  const uint64_t stop = bench.cycle() + budget;
  while (bench.cycle() < stop) {
    bench.run(1024);
    const uint32_t now = APD_GET(snapshot_read(bench, control, APD_ACQ_COUNTS),
                                 APD_ACQ_COUNTS_DWELLS);
    if (now != start) return now;
  }
  return start;
}

}  // namespace

void test_interrupts(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  Vapd_top& dut = bench.dut();
  bench.axis().set_ready_probability(1.0);
  uint32_t mismatch = 0;
  const uint32_t locks = APD_IRQ_PN_LOCK | APD_IRQ_CARRIER_LOCK | APD_IRQ_SYMBOL_LOCK;

  // CAUSES WITH EVERY ENABLE CLEAR
  if (!link.bring_up(link.cycles(40.0))) return;
  uint32_t causes = read_causes(bench, 0, mismatch);
  Report::get().note("IRQ_STATUS 0x%03x on reaching DATA_VALID", causes);
  CHECK((causes & (locks | APD_IRQ_DATA_VALID)) == (locks | APD_IRQ_DATA_VALID),
        "IRQ_STATUS 0x%03x lacks a lock or DATA_VALID cause", causes);
  CHECK((causes & (APD_IRQ_DROPOUT | APD_IRQ_OVERFLOW | APD_IRQ_APPLY_ERROR | APD_IRQ_TICK)) == 0,
        "IRQ_STATUS 0x%03x shows a cause that did not happen", causes);

  // ENABLE, BYTE STROBES AND W1C
  bench.write(APD_IRQ_ENABLE, APD_IRQ_DATA_VALID);
  bench.tick();
  CHECK(dut.irq == 1, "irq low with DATA_VALID pending and enabled");
  bench.write(APD_IRQ_STATUS, APD_IRQ_DATA_VALID, 0x2);
  causes = read_causes(bench, APD_IRQ_DATA_VALID, mismatch);
  CHECK(causes & APD_IRQ_DATA_VALID, "W1C with the lane strobe low cleared DATA_VALID");
  bench.write(APD_IRQ_STATUS, APD_IRQ_DATA_VALID | APD_IRQ_OVERFLOW);
  bench.tick();
  CHECK(dut.irq == 0, "irq high after its only enabled cause was cleared");
  causes = read_causes(bench, APD_IRQ_DATA_VALID, mismatch);
  CHECK((causes & APD_IRQ_DATA_VALID) == 0, "W1C left DATA_VALID set");
  CHECK((causes & locks) == locks, "W1C of DATA_VALID cleared a lock cause");
  CHECK((causes & APD_IRQ_OVERFLOW) == 0, "W1C of a clear cause set it");
  bench.write(APD_IRQ_ENABLE, APD_IRQ_PN_LOCK);
  bench.tick();
  CHECK(dut.irq == 1, "irq low with PN_LOCK pending and newly enabled");
  bench.write(APD_IRQ_ENABLE, 0);
  bench.tick();
  CHECK(dut.irq == 0, "irq high with every enable clear");
  chain.clear_causes();

  // TICK
  bench.write(APD_IRQ_ENABLE, APD_IRQ_TICK);
  const std::vector<uint32_t> first_snapshot = snapshot_words(bench);
  bench.run(5000);
  bench.set_tick_input(true);
  unsigned latency = 0;
  while (!dut.irq && latency < 16) {
    bench.tick();
    ++latency;
  }
  Report::get().note("tick pin edge to irq: %u cycles", latency);
  CHECK(latency == kTickLatency, "tick reached irq after %u cycles, expected %u", latency,
        kTickLatency);
  const std::vector<uint32_t> second_snapshot = snapshot_words(bench);
  CHECK(first_snapshot != second_snapshot, "no status snapshot register moved on a tick edge");
  bench.write(APD_IRQ_STATUS, APD_IRQ_TICK);
  bench.run(200);
  causes = read_causes(bench, APD_IRQ_TICK, mismatch);
  CHECK((causes & APD_IRQ_TICK) == 0, "tick held high set IRQ_STATUS.TICK again");
  CHECK(second_snapshot == snapshot_words(bench), "tick held high took another snapshot");
  bench.set_tick_input(false);
  bench.run(3);
  bench.set_tick_input(true);
  bench.run(3);
  bench.set_tick_input(false);
  bench.run(8);
  causes = read_causes(bench, APD_IRQ_TICK, mismatch);
  CHECK(causes & APD_IRQ_TICK, "a three-cycle tick pulse set no cause");
  chain.clear_causes();

  // OVERFLOW
  bench.write(APD_IRQ_ENABLE, APD_IRQ_OVERFLOW);
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  bench.axis().stall(true);
  bench.run(static_cast<uint64_t>((APD_FIFO_DEPTH + 3) * symbol_cycles));
  const uint32_t level = APD_GET(bench.read(APD_FIFO_STATUS), APD_FIFO_STATUS_LEVEL);
  const uint32_t dropped = bench.read(APD_OVERFLOW_COUNT);
  causes = read_causes(bench, APD_IRQ_OVERFLOW, mismatch);
  Report::get().note("sink stalled for %u symbols: FIFO level %u, OVERFLOW_COUNT %u",
                     APD_FIFO_DEPTH + 3, level, dropped);
  CHECK(level == APD_FIFO_DEPTH && dropped >= 2 && dropped <= 4,
        "FIFO level %u and OVERFLOW_COUNT %u after a stall of 19 symbols", level, dropped);
  CHECK(causes & APD_IRQ_OVERFLOW, "IRQ_STATUS.OVERFLOW not set");
  CHECK(dut.irq == 1, "irq low with OVERFLOW pending and enabled");
  bench.axis().stall(false);
  bench.run(64);
  chain.clear_causes();

  // APPLY ERROR
  bench.write(APD_IRQ_ENABLE, APD_IRQ_APPLY_ERROR);
  refused_apply(link, kStructural[0]);
  const uint32_t segment = bench.read(APD_ACQ_SEGMENT);
  bench.write(APD_ACQ_SEGMENT, segment ^ APD_ACQ_SEGMENT_DWELL_LEN_MASK);
  link.apply();
  bench.tick();
  CHECK(dut.irq == 1, "irq low after a refused apply with APPLY_ERROR enabled");
  bench.write(APD_ACQ_SEGMENT, segment);
  chain.clear_causes();

  // DROPOUT, LOCK LOSS AND SEARCH WRAP
  const uint32_t enable = locks | APD_IRQ_DATA_VALID | APD_IRQ_DROPOUT | APD_IRQ_SEARCH_WRAP;
  bench.write(APD_IRQ_ENABLE, enable);
  bench.tick();
  CHECK(dut.irq == 0, "irq high with nothing pending");
  const uint32_t dropouts_before = link.dropouts();
  bench.generator().set_signal(false);
  const uint64_t fade = bench.cycle();
  uint64_t irq_cycle = 0;
  while (!dut.irq && bench.cycle() - fade < link.cycles(30.0)) bench.tick();
  irq_cycle = bench.cycle();
  CHECK(dut.irq == 1, "no interrupt within 30 ms of the signal going away");
  causes = read_causes(bench, enable, mismatch);
  Report::get().note("signal off: irq after %.3f ms with IRQ_STATUS 0x%03x",
                     link.milliseconds(irq_cycle - fade), causes);
  if (!CHECK(link.run_until(APD_STATE_PN_SEARCH, link.cycles(40.0)),
             "PN_SEARCH not reached with the signal off")) {
    return;
  }
  bench.run(link.cycles(2.0));
  causes = read_causes(bench, enable, mismatch);
  const uint32_t events = link.events();
  Report::get().note("in PN_SEARCH without signal: IRQ_STATUS 0x%03x, RX_EVENTS 0x%03x, "
                     "%u dropouts", causes, events, link.dropouts() - dropouts_before);
  CHECK((causes & (enable & ~APD_IRQ_SEARCH_WRAP)) == (enable & ~APD_IRQ_SEARCH_WRAP),
        "IRQ_STATUS 0x%03x lacks a cause of the lost link", causes);
  CHECK(causes & APD_IRQ_SEARCH_WRAP, "no search wrap 2 ms into PN_SEARCH without signal");
  CHECK(link.dropouts() > dropouts_before, "DROPOUT_COUNT did not move");
  CHECK((events & (APD_RX_EVENTS_PN_LOCK_MASK | APD_RX_EVENTS_CARRIER_LOCK_MASK |
                   APD_RX_EVENTS_SYMBOL_LOCK_MASK)) == 0,
        "a lock is still asserted in PN_SEARCH without signal (RX_EVENTS 0x%03x)", events);
  CHECK(dut.irq == 1, "irq low with causes pending and enabled");

  // REACQUISITION
  chain.clear_causes();
  bench.generator().set_signal(true);
  CHECK(link.run_until(APD_STATE_DATA_VALID, link.cycles(60.0)), "DATA_VALID not reached again");
  causes = read_causes(bench, enable, mismatch);
  CHECK((causes & (locks | APD_IRQ_DATA_VALID)) == (locks | APD_IRQ_DATA_VALID),
        "IRQ_STATUS 0x%03x lacks a lock or DATA_VALID cause after reacquisition", causes);
  CHECK(mismatch == 0, "irq differed from IRQ_STATUS and IRQ_ENABLE in %u reads", mismatch);
}

void test_apply_states(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(1.0);

  bench.hardware_reset(20);
  bench.run(8);
  if (!chain.program()) return;
  chain.clear_causes();
  bench.generator().set_signal(false);
  chain.enable(true);
  size_t change_index = 0;
  std::vector<unsigned> tested;

  // AGC_SETTLE AND PN_SEARCH WITHOUT SIGNAL
  if (link.run_until(APD_STATE_AGC_SETTLE, 64, 4)) {
    refused_apply(link, kStructural[change_index++ % 7]);
    tested.push_back(APD_STATE_AGC_SETTLE);
  }
  if (!CHECK(link.run_until(APD_STATE_PN_SEARCH, link.cycles(5.0)), "PN_SEARCH not reached")) {
    return;
  }
  refused_apply(link, kStructural[change_index++ % 7]);
  tested.push_back(APD_STATE_PN_SEARCH);

  // RUN-TIME FIELD IN MID-DWELL
  // thresh_mult is taken at a dwell start, so the dwell in progress keeps the old threshold
  const uint32_t control = chain.control();
  const uint64_t dwell_cycles = static_cast<uint64_t>(
      APD_GET(bench.read(APD_ACQ_SEGMENT + APD_ACTIVE_OFFSET), APD_ACQ_SEGMENT_SEG_LEN) *
      APD_GET(bench.read(APD_ACQ_SEGMENT + APD_ACTIVE_OFFSET), APD_ACQ_SEGMENT_DWELL_LEN) * 16);
  const uint32_t old_multiplier = APD_GET(bench.read(APD_ACQ_THRESH_MULT + APD_ACTIVE_OFFSET),
                                          APD_ACQ_THRESH_MULT_THRESH_MULT);
  const uint32_t new_multiplier = old_multiplier + old_multiplier / 2;
  next_dwell(bench, control, 3 * dwell_cycles);
  next_dwell(bench, control, 3 * dwell_cycles);
  bench.run(dwell_cycles / 3);
  const uint32_t floor_before = snapshot_read(bench, control, APD_ACQ_NOISE_FLOOR);
  const uint32_t threshold_before = bench.read(APD_ACQ_THRESHOLD);
  const uint32_t dwell_before = APD_GET(bench.read(APD_ACQ_COUNTS), APD_ACQ_COUNTS_DWELLS);
  CHECK_EQ(threshold_before, expected_threshold(old_multiplier, floor_before),
           "threshold of a search dwell before the apply");
  link.write_field(APD_ACQ_THRESH_MULT, APD_ACQ_THRESH_MULT_THRESH_MULT_MASK, new_multiplier);
  CHECK(link.apply(), "apply of a run-time field refused in PN_SEARCH");
  CHECK_EQ(APD_GET(bench.read(APD_ACQ_THRESH_MULT + APD_ACTIVE_OFFSET),
                   APD_ACQ_THRESH_MULT_THRESH_MULT),
           new_multiplier, "active thresh_mult after the apply");
  const uint32_t threshold_after = snapshot_read(bench, control, APD_ACQ_THRESHOLD);
  const uint32_t dwell_after = APD_GET(bench.read(APD_ACQ_COUNTS), APD_ACQ_COUNTS_DWELLS);
  CHECK(dwell_after == dwell_before, "the dwell ended during the apply");
  CHECK_EQ(threshold_after, threshold_before, "threshold of the dwell in progress after the apply");
  next_dwell(bench, control, 3 * dwell_cycles);
  bench.run(2048);
  const uint32_t floor_next = snapshot_read(bench, control, APD_ACQ_NOISE_FLOOR);
  const uint32_t threshold_next = bench.read(APD_ACQ_THRESHOLD);
  Report::get().note("thresh_mult %u -> %u in mid-dwell: threshold %u (floor %u), next dwell %u "
                     "(floor %u)", old_multiplier, new_multiplier, threshold_before,
                     floor_before, threshold_next, floor_next);
  CHECK_EQ(threshold_next, expected_threshold(new_multiplier, floor_next),
           "threshold of the first dwell after the apply");
  link.write_field(APD_ACQ_THRESH_MULT, APD_ACQ_THRESH_MULT_THRESH_MULT_MASK, old_multiplier);
  CHECK(link.apply(), "apply of a run-time field refused in PN_SEARCH");

  // LATER STATES WITH THE SIGNAL ON
  bench.generator().set_signal(true);
  const uint64_t stop = bench.cycle() + link.cycles(40.0);
  while (bench.cycle() < stop) {
    const unsigned now = link.poll();
    bool done = false;
    for (unsigned state : tested) done |= state == now;
    if (!done && now >= APD_STATE_PN_VERIFY) {
      refused_apply(link, kStructural[change_index++ % 7]);
      tested.push_back(now);
      if (now == APD_STATE_DATA_VALID) break;
    }
    bench.run(1024);
  }
  std::string names;
  for (unsigned state : tested) names += std::string(" ") + state_name(state);
  Report::get().note("structural apply refused in%s", names.c_str());
  CHECK(tested.size() >= 5 && tested.back() == APD_STATE_DATA_VALID,
        "structural apply tested in only %zu states", tested.size());
  CHECK(std::find(tested.begin(), tested.end(), APD_STATE_PN_VERIFY) != tested.end(),
        "no structural apply in PN_VERIFY");
  CHECK(link.run_until(APD_STATE_DATA_VALID, link.cycles(10.0)),
        "refused applies kept the receiver from DATA_VALID");
}

void test_retune(VerilatedContext* context, const TestSetup& setup) {
  TestSetup tuned = setup;
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, tuned);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(setup.ready_probability);
  const std::string cases = link_text("cases", "dv/tests/cases");
  CaseFile second(cases + "/" + link_text("second", "link_retune") + ".txt");
  SignalConfig other = setup.signal;
  std::string error;
  if (!CHECK(second.ok() && other.load(second, error), "second signal case: %s",
             error.c_str())) {
    return;
  }

  double acquired_ms[2] = {0.0, 0.0};
  for (int pass = 0; pass < 2; ++pass) {
    const SignalConfig& signal = pass == 0 ? setup.signal : other;
    const double symbol_cycles = signal.sample_rate / signal.symbol_rate;
    uint64_t start = 0;
    if (pass == 0) {
      if (!link.bring_up(link.cycles(40.0))) return;
      acquired_ms[0] = link.now_ms();
    } else {
      // RETUNE IN IDLE
      chain.enable(false);
      if (!CHECK(link.run_until(APD_STATE_IDLE, 64, 4), "IDLE not reached after the disable")) {
        return;
      }
      tuned.signal = other;
      if (!chain.program()) return;
      const uint32_t chip_lo = bench.read(APD_CG_CHIP_RATE_LO + APD_ACTIVE_OFFSET);
      const uint32_t hsym = bench.read(APD_SS_HSYM_RATE + APD_ACTIVE_OFFSET);
      const uint64_t chip_word = chip_rate_word(other.chip_rate, other.sample_rate);
      CHECK_EQ(chip_lo, static_cast<uint32_t>(chip_word & 0xffffffffu),
               "active chip rate after the retune");
      CHECK_EQ(hsym, static_cast<uint32_t>(half_symbol_rate_word(other.symbol_rate,
                                                                  other.sample_rate)),
               "active half-symbol rate after the retune");

      // The stimulus changes rates while the receiver waits in IDLE
      bench.generator() = IfGenerator(other, make_code(setup.code), setup.seed ^ 0x2545u);
      chain.forget_beats();
      chain.clear_causes();
      start = bench.cycle();
      chain.enable(true);
      if (!CHECK(link.run_until(APD_STATE_DATA_VALID, link.cycles(40.0)),
                 "DATA_VALID not reached at %.3f Mchip/s and %.1f ksym/s", other.chip_rate * 1e-6,
                 other.symbol_rate * 1e-3)) {
        chain.print_status();
        return;
      }
      acquired_ms[1] = link.milliseconds(bench.cycle() - start);
    }
    Report::get().note("acquisition %d at %.3f Mchip/s and %.1f ksym/s: DATA_VALID after %.3f ms",
                       pass + 1, signal.chip_rate * 1e-6, signal.symbol_rate * 1e-3,
                       acquired_ms[pass]);
    const uint64_t budget = static_cast<uint64_t>(800 * symbol_cycles);
    if (!chain.collect_checked(400, budget, "after a retune")) return;
    chain.check_symbols(4, chain.decisions().size(), pass == 0 ? "first rates" : "second rates");
  }
}

namespace {

// Cycle-exact access whose access phase is the given bench cycle, while the tick pin follows a
// pulse that starts at tick_cycle
struct RaceResult {
  uint64_t first_irq = 0;  // first cycle with irq high, 0 if never
  uint64_t irq_cycles = 0;
};

RaceResult race(TopBench& bench, uint64_t tick_cycle, uint64_t access_cycle, uint32_t address,
                uint32_t data, uint64_t stop) {
  RaceResult result;
  while (bench.cycle() < stop) {
    const uint64_t now = bench.cycle();
    if (now == tick_cycle) bench.set_tick_input(true);
    if (now == tick_cycle + 4) bench.set_tick_input(false);
    if (now + 1 == access_cycle) bench.apb().start_write(address, data);
    bench.tick();
    if (bench.dut().irq) {
      if (result.first_irq == 0) result.first_irq = bench.cycle();
      ++result.irq_cycles;
    }
  }
  CHECK(!bench.apb().busy() && !bench.apb().last().error && bench.apb().last().wait_states == 0,
        "race write to 0x%03x did not complete in its access cycle", address);
  return result;
}

}  // namespace

void test_irq_races(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  Vapd_top& dut = bench.dut();
  bench.hardware_reset(20);
  bench.run(8);
  if (!chain.program()) return;

  // TICK LATENCY
  // A cause raised in cycle n reaches IRQ_STATUS and irq in cycle n + 1, so the cycle of the
  // TICK cause follows from the first cycle with irq high.
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
  bench.write(APD_IRQ_ENABLE, APD_IRQ_TICK);
  const uint64_t pin_cycle = bench.cycle() + 2;
  const RaceResult probe =
      race(bench, pin_cycle, pin_cycle + 1, APD_IRQ_ENABLE, APD_IRQ_TICK, pin_cycle + 12);
  const uint64_t latency = probe.first_irq - pin_cycle;
  Report::get().note("tick pin high in cycle %llu, irq high from cycle %llu",
                     static_cast<unsigned long long>(pin_cycle),
                     static_cast<unsigned long long>(probe.first_irq));
  if (!CHECK(probe.first_irq != 0 && latency == 3, "tick reached irq %llu cycles after the pin",
             static_cast<unsigned long long>(latency))) {
    return;
  }
  const uint64_t cause_offset = latency - 1;

  unsigned outcomes = 0;
  for (int offset = -2; offset <= 2; ++offset) {
    // W1C AGAINST A NEW TICK CAUSE
    // The bit was set before. A clear in an earlier cycle loses to the new cause, a clear in
    // the same cycle loses too, and a later clear wins.
    bench.write(APD_IRQ_ENABLE, APD_IRQ_TICK);
    bench.set_tick_input(true);
    bench.run(4);
    bench.set_tick_input(false);
    bench.run(8);
    CHECK(bench.read(APD_IRQ_STATUS) & APD_IRQ_TICK, "TICK cause not pending before the race");
    uint64_t tick_cycle = bench.cycle() + 6;
    uint64_t cause = tick_cycle + cause_offset;
    race(bench, tick_cycle, cause + offset, APD_IRQ_STATUS, APD_IRQ_TICK, cause + 12);
    const bool set = (bench.read(APD_IRQ_STATUS) & APD_IRQ_TICK) != 0;
    const bool expected_set = offset <= 0;
    Report::get().note("W1C %+d cycles from the new cause: TICK %s", offset,
                       set ? "set" : "clear");
    CHECK(set == expected_set, "W1C %+d cycles from a new TICK cause left the bit %s", offset,
          set ? "set" : "clear");
    CHECK(dut.irq == (set ? 1 : 0), "irq %d with TICK %s and enabled", dut.irq,
          set ? "set" : "clear");
    outcomes += set == expected_set ? 1 : 0;

    // IRQ_ENABLE SET AGAINST A NEW CAUSE
    bench.write(APD_IRQ_ENABLE, 0);
    bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
    bench.run(8);
    tick_cycle = bench.cycle() + 6;
    cause = tick_cycle + cause_offset;
    const uint64_t enable_cycle = cause + offset;
    RaceResult raised =
        race(bench, tick_cycle, enable_cycle, APD_IRQ_ENABLE, APD_IRQ_TICK, cause + 12);
    const uint64_t expected_rise = std::max(cause, enable_cycle) + 1;
    const long long rise_after = static_cast<long long>(raised.first_irq - cause);
    CHECK(raised.first_irq == expected_rise,
          "IRQ_ENABLE written %+d cycles from the cause: irq rose %lld cycles after the cause, "
          "expected %lld", offset, static_cast<long long>(raised.first_irq - cause),
          static_cast<long long>(expected_rise - cause));
    CHECK(bench.read(APD_IRQ_ENABLE) == APD_IRQ_TICK &&
              (bench.read(APD_IRQ_STATUS) & APD_IRQ_TICK) != 0,
          "IRQ_ENABLE write %+d cycles from the cause: one of the two was lost", offset);

    // IRQ_ENABLE CLEAR AGAINST A NEW CAUSE
    bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
    bench.run(8);
    tick_cycle = bench.cycle() + 6;
    cause = tick_cycle + cause_offset;
    const uint64_t disable_cycle = cause + offset;
    RaceResult cleared = race(bench, tick_cycle, disable_cycle, APD_IRQ_ENABLE, 0, cause + 12);
    const uint64_t expected_high = disable_cycle > cause ? disable_cycle - cause : 0;
    CHECK(cleared.irq_cycles == expected_high,
          "IRQ_ENABLE cleared %+d cycles from the cause: irq high for %llu cycles, expected %llu",
          offset, static_cast<unsigned long long>(cleared.irq_cycles),
          static_cast<unsigned long long>(expected_high));
    CHECK(bench.read(APD_IRQ_STATUS) & APD_IRQ_TICK, "TICK cause lost against an enable clear");
    Report::get().note("IRQ_ENABLE %+d cycles from the cause: set gives irq %lld cycles after "
                       "the cause, clear leaves irq high for %llu cycles", offset, rise_after,
                       static_cast<unsigned long long>(cleared.irq_cycles));
    bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
  }
  CHECK(outcomes == 5, "W1C race outcomes wrong in %u of 5 offsets", 5 - outcomes);
}

}  // namespace apd
