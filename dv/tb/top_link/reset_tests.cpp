#include <cstdio>
#include <map>
#include <memory>
#include <vector>

#include "link_common.h"

namespace apd {

namespace {

constexpr uint32_t kResetVga = 128;
constexpr unsigned kHardwareResetCycles = 24;
constexpr unsigned kReleaseWaitStates = 3;  // host reset synchronizer
constexpr unsigned kChainHeldCycles = 18;   // 16 of soft reset plus the chain synchronizer
constexpr uint32_t kShadowMarker = APD_FE_SETTLE_RESET ^ 0x3c3u;

// Port outputs seen in one cycle
struct PortFaults {
  uint64_t vga = 0;
  uint64_t apb = 0;
  uint64_t stream = 0;
  uint64_t irq = 0;
};

void check_held_ports(TopBench& bench, PortFaults& faults) {
  Vapd_top& dut = bench.dut();
  faults.vga += dut.vga_gain != kResetVga ? 1 : 0;
  faults.apb += (dut.apb_pready || dut.apb_pslverr || dut.apb_prdata) ? 1 : 0;
  faults.stream += (dut.axis_tvalid || dut.axis_tdata) ? 1 : 0;
  faults.irq += dut.irq ? 1 : 0;
}

// Stalls the sink until a beat is on offer with more queued behind it
bool fill_fifo(TopBench& bench, unsigned level, uint64_t budget) {
  bench.axis().stall(true);
  const uint64_t stop = bench.cycle() + budget;
  while (bench.cycle() < stop) {
    bench.run(256);
    if (APD_GET(bench.read(APD_FIFO_STATUS), APD_FIFO_STATUS_LEVEL) >= level) return true;
  }
  return false;
}

// Wait states of an access whose access phase starts offset cycles after rst_n rises
unsigned access_after_release(TopBench& bench, unsigned offset, uint32_t& data, bool& error) {
  bench.apb().abort();
  bench.set_reset(true);
  bench.run(8);
  if (offset == 0) {
    bench.apb().start_read(APD_FE_SETTLE);
    bench.tick();
    bench.set_reset(false);
  } else {
    bench.set_reset(false);
    bench.run(offset - 1);
    bench.apb().start_read(APD_FE_SETTLE);
  }
  while (bench.apb().busy()) bench.tick();
  data = bench.apb().last().data;
  error = bench.apb().last().error;
  return bench.apb().last().wait_states;
}

// Takes beats only when the receive state allows new symbols
bool reacquire(Link& link, const TestSetup& setup, size_t beats_allowed, const char* label) {
  TopBench& bench = link.bench();
  const size_t beats_before = bench.axis().beats().size();
  bench.axis().stall(false);
  bench.axis().set_ready_probability(setup.ready_probability);
  const uint64_t stop = bench.cycle() + link.cycles(40.0);
  bool reached = false;
  size_t early = 0;
  while (bench.cycle() < stop) {
    const unsigned state = link.poll();
    early = bench.axis().beats().size() - beats_before;
    if (state == APD_STATE_DATA_VALID) {
      reached = true;
      break;
    }
    bench.run(512);
  }
  Report::get().note("%s: DATA_VALID again at %.3f ms, %zu beats before it", label,
                     link.now_ms(), early);
  CHECK(reached, "%s: DATA_VALID not reached again", label);
  CHECK(early <= beats_allowed, "%s: %zu beats left the stream before DATA_VALID", label, early);
  return reached;
}

bool collect_and_check(Link& link, const TestSetup& setup, const char* label) {
  ChainDriver& chain = link.chain();
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  chain.forget_beats();
  if (!chain.collect_checked(300, static_cast<uint64_t>(600 * symbol_cycles), label)) return false;
  return chain.check_symbols(4, chain.decisions().size(), label);
}

void hardware_reset_ports(Link& link, const TestSetup& setup) {
  TopBench& bench = link.bench();
  ChainDriver& chain = link.chain();
  Vapd_top& dut = bench.dut();

  // TRAFFIC ON EVERY PORT
  bench.write(APD_IRQ_ENABLE, APD_IRQ_ALL);
  bench.run(2);
  CHECK(dut.irq == 1, "irq low with causes pending before the reset");
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  if (!CHECK(fill_fifo(bench, 4, static_cast<uint64_t>(12 * symbol_cycles)),
             "FIFO did not fill behind a stalled sink")) {
    return;
  }
  bench.axis().stall(false);
  bench.axis().set_ready_probability(1.0);

  // RST_N LOW IN THE ACCESS PHASE OF A WRITE
  bench.apb().start_write(APD_FE_SETTLE, kShadowMarker);
  bench.tick();
  bench.set_reset(true);
  bench.axis().forget();
  PortFaults faults;
  for (unsigned cycle = 0; cycle < kHardwareResetCycles; ++cycle) {
    // A tick edge while rst_n is low must leave nothing behind
    bench.set_tick_input(cycle >= 8 && cycle < 12);
    bench.tick();
    check_held_ports(bench, faults);
  }
  CHECK(bench.apb().busy(), "a write cut by rst_n completed");
  bench.apb().abort();
  CHECK(faults.vga == 0, "vga_gain left %u in %llu cycles of rst_n", kResetVga,
        static_cast<unsigned long long>(faults.vga));
  CHECK(faults.apb == 0, "APB outputs not low and zero in %llu cycles of rst_n",
        static_cast<unsigned long long>(faults.apb));
  CHECK(faults.stream == 0, "stream outputs not low and zero in %llu cycles of rst_n",
        static_cast<unsigned long long>(faults.stream));
  CHECK(faults.irq == 0, "irq high in %llu cycles of rst_n",
        static_cast<unsigned long long>(faults.irq));

  // FIRST CYCLE AFTER RST_N
  // The write's access phase lands in the first cycle after the release, the sink is ready
  // and a tick edge arrives on the same cycle.
  const size_t beats_before = bench.axis().beats().size();
  bench.apb().start_write(APD_FE_SETTLE, kShadowMarker);
  bench.tick();
  bench.set_reset(false);
  bench.set_tick_input(true);
  uint64_t offered = 0;
  while (bench.apb().busy()) {
    bench.tick();
    offered += dut.axis_tvalid ? 1 : 0;
  }
  const ApbTransfer first = bench.apb().last();
  bench.run(8);
  bench.set_tick_input(false);
  Report::get().note("write in the first cycle after rst_n: %u wait states, error %d",
                     first.wait_states, first.error ? 1 : 0);
  CHECK(first.wait_states == kReleaseWaitStates && !first.error,
        "first access after rst_n took %u wait states (error %d), expected %u",
        first.wait_states, first.error ? 1 : 0, kReleaseWaitStates);
  CHECK_EQ(bench.read(APD_FE_SETTLE), kShadowMarker, "shadow written in the first cycle");
  CHECK(offered == 0 && bench.axis().beats().size() == beats_before,
        "stream offered a beat after rst_n");
  const uint32_t causes = bench.read(APD_IRQ_STATUS);
  const uint32_t frontend = bench.read(APD_FE_STATUS);
  Report::get().note("tick edge in the first cycle after rst_n: IRQ_STATUS 0x%03x, FE_STATUS "
                     "0x%08x", causes, frontend);
  CHECK(((causes & APD_IRQ_TICK) != 0) == (frontend != 0),
        "tick cause and snapshot disagree after rst_n");
  CHECK((causes & ~APD_IRQ_TICK) == 0, "IRQ_STATUS 0x%03x after rst_n", causes);
  CHECK_EQ(bench.read(APD_IRQ_ENABLE), 0u, "IRQ_ENABLE after rst_n");
  CHECK(dut.irq == 0, "irq high after rst_n");
  CHECK_EQ(bench.read(APD_FIFO_STATUS), 0u, "FIFO_STATUS after rst_n");
  CHECK_EQ(bench.read(APD_SYMBOL_COUNT), 0u, "SYMBOL_COUNT after rst_n");
  CHECK_EQ(bench.read(APD_CTRL), 0u, "CTRL after rst_n");
  CHECK_EQ(bench.read(APD_CR_SWEEP_LOW + APD_ACTIVE_OFFSET), APD_CR_SWEEP_LOW_RESET,
           "active CR_SWEEP_LOW after rst_n");
  CHECK(dut.vga_gain == kResetVga, "vga_gain %u in IDLE after rst_n", dut.vga_gain);

  // ACCESS PHASES STARTING LATER AFTER THE RELEASE
  for (unsigned offset = 0; offset <= kReleaseWaitStates; ++offset) {
    uint32_t data = 0;
    bool error = false;
    const unsigned waits = access_after_release(bench, offset, data, error);
    CHECK(waits == kReleaseWaitStates - offset && !error && data == APD_FE_SETTLE_RESET,
          "access phase %u cycles after rst_n: %u wait states, error %d, data 0x%08x", offset,
          waits, error ? 1 : 0, data);
  }

  // RELINK
  if (!chain.program()) return;
  chain.clear_causes();
  chain.enable(true);
  if (!reacquire(link, setup, 0, "after rst_n")) return;
  collect_and_check(link, setup, "after rst_n");
}

void soft_reset_ports(Link& link, const TestSetup& setup) {
  TopBench& bench = link.bench();
  ChainDriver& chain = link.chain();
  Vapd_top& dut = bench.dut();
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;

  // One enabled cause stays pending, so irq must stay high
  chain.clear_causes();
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
  bench.write(APD_IRQ_ENABLE, APD_IRQ_ALL);
  bench.tick();
  CHECK(dut.irq == 0, "irq high with every cause cleared");
  bench.write(APD_IRQ_ENABLE, APD_IRQ_PN_LOCK);
  if (!CHECK(fill_fifo(bench, 4, static_cast<uint64_t>(12 * symbol_cycles)),
             "FIFO did not fill behind a stalled sink")) {
    return;
  }
  const uint32_t pending = bench.read(APD_IRQ_STATUS);
  CHECK(pending == 0 || pending == APD_IRQ_OVERFLOW,
        "IRQ_STATUS 0x%03x in DATA_VALID before the soft reset", pending);
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
  bench.write(APD_IRQ_ENABLE, APD_IRQ_TICK);
  bench.set_tick_input(true);
  bench.run(6);
  bench.set_tick_input(false);
  bench.run(4);
  CHECK(dut.irq == 1, "irq low with a tick cause pending");
  const uint8_t offered = dut.axis_tdata;
  CHECK(dut.axis_tvalid == 1, "no beat on offer before the soft reset");
  const uint32_t symbols_before = bench.read(APD_SYMBOL_COUNT);

  // SOFT RESET WITH BACK-TO-BACK READS
  bench.write(APD_CTRL, chain.control() | APD_CTRL_SOFT_RESET_MASK);
  const uint64_t written = bench.cycle();  // first cycle after the write
  uint64_t stalled = 0, errors = 0, lost_beat = 0, irq_low = 0, vga_off = 0;
  uint64_t held_reads = 0, state_wrong = 0, events_wrong = 0;
  bool marker_written = false;
  while (bench.cycle() < written + kChainHeldCycles + 12) {
    const uint64_t setup_cycle = bench.cycle();
    // The first and last held cycles are left out, because the cycle in which RX_STATE and
    // RX_EVENTS follow the chain reset is not fixed
    const bool held = setup_cycle > written && setup_cycle + 1 < written + kChainHeldCycles;
    if (held && !marker_written && setup_cycle >= written + 6) {
      bench.apb().start_write(APD_FE_SETTLE, kShadowMarker);
      marker_written = true;
    } else {
      bench.apb().start_read((setup_cycle & 1) ? APD_RX_EVENTS : APD_RX_STATE);
    }
    const ApbTransfer request = bench.apb().last();
    while (bench.apb().busy()) {
      bench.tick();
      lost_beat += (dut.axis_tvalid != 1 || dut.axis_tdata != offered) ? 1 : 0;
      irq_low += dut.irq != 1 ? 1 : 0;
      if (bench.cycle() < written + kChainHeldCycles) {
        vga_off += dut.vga_gain != kResetVga ? 1 : 0;
      }
    }
    const ApbTransfer& done = bench.apb().last();
    stalled += done.wait_states != 0 ? 1 : 0;
    errors += done.error ? 1 : 0;
    if (held && !done.write) {
      ++held_reads;
      if (request.address == APD_RX_STATE) {
        state_wrong += done.data != APD_RX_STATE_CHAIN_RESET_MASK ? 1 : 0;
      } else {
        events_wrong += done.data != 0 ? 1 : 0;
      }
    }
  }
  Report::get().note("%llu reads while the chain was held, none stalled: %s",
                     static_cast<unsigned long long>(held_reads), stalled ? "no" : "yes");
  CHECK(stalled == 0 && errors == 0, "%llu accesses around the soft reset stalled, %llu erred",
        static_cast<unsigned long long>(stalled), static_cast<unsigned long long>(errors));
  CHECK(state_wrong == 0, "RX_STATE not the chain reset value in %llu reads while held",
        static_cast<unsigned long long>(state_wrong));
  CHECK(events_wrong == 0, "RX_EVENTS nonzero in %llu reads while held",
        static_cast<unsigned long long>(events_wrong));
  CHECK(lost_beat == 0, "the beat on offer changed or vanished in %llu cycles",
        static_cast<unsigned long long>(lost_beat));
  CHECK(irq_low == 0, "irq dropped in %llu cycles of the soft reset",
        static_cast<unsigned long long>(irq_low));
  CHECK(vga_off == 0, "vga_gain left %u in %llu cycles while the chain was held", kResetVga,
        static_cast<unsigned long long>(vga_off));
  CHECK_EQ(bench.read(APD_FE_SETTLE), kShadowMarker, "shadow written while the chain was held");
  CHECK_EQ(bench.read(APD_IRQ_STATUS), APD_IRQ_TICK, "IRQ_STATUS after the soft reset");
  CHECK_EQ(bench.read(APD_SYMBOL_COUNT), symbols_before, "SYMBOL_COUNT across the soft reset");
  const uint32_t fifo = bench.read(APD_FIFO_STATUS);
  CHECK(APD_GET(fifo, APD_FIFO_STATUS_LEVEL) == 1 && APD_GET(fifo, APD_FIFO_STATUS_OFFERED) == 1,
        "FIFO_STATUS 0x%08x after the soft reset, expected only the beat on offer", fifo);

  // TICK WHILE HELD AND IN THE FIRST CYCLE AFTER
  // Each soft reset below is short, so the snapshot of the first must show the chain reset.
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
  bench.write(APD_CTRL, chain.control() | APD_CTRL_SOFT_RESET_MASK);
  const uint64_t second = bench.cycle();
  bench.run(4);
  bench.set_tick_input(true);
  bench.run(4);
  bench.set_tick_input(false);
  while (bench.cycle() < second + kChainHeldCycles) bench.tick();
  const uint32_t held_causes = bench.read(APD_IRQ_STATUS);
  CHECK(held_causes & APD_IRQ_TICK, "a tick edge while the chain was held set no cause");
  CHECK_EQ(bench.read(APD_ACQ_COUNTS), 0u, "ACQ_COUNTS snapshot while the chain was held");
  CHECK_EQ(bench.read(APD_CR_DOPPLER), 0u, "CR_DOPPLER snapshot while the chain was held");

  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
  bench.write(APD_CTRL, chain.control() | APD_CTRL_SOFT_RESET_MASK);
  const uint64_t third = bench.cycle();
  while (bench.cycle() < third + kChainHeldCycles - 1) bench.tick();
  // Setup phase in the last held cycle, access phase and tick edge in the first free one
  bench.apb().start_read(APD_RX_STATE);
  bench.tick();
  bench.set_tick_input(true);
  bench.axis().stall(false);
  bench.axis().set_ready_probability(1.0);
  while (bench.apb().busy()) bench.tick();
  const ApbTransfer first = bench.apb().last();
  bench.run(6);
  bench.set_tick_input(false);
  Report::get().note("read of RX_STATE in the first cycle after the chain reset: 0x%03x, %u "
                     "wait states", first.data, first.wait_states);
  CHECK(first.wait_states == 0 && !first.error, "access in the first cycle after the chain "
        "reset took %u wait states, error %d", first.wait_states, first.error ? 1 : 0);
  CHECK(APD_GET(first.data, APD_RX_STATE_STATE) <= APD_STATE_AGC_SETTLE,
        "RX_STATE 0x%03x in the first cycle after the chain reset", first.data);
  CHECK(bench.read(APD_IRQ_STATUS) & APD_IRQ_TICK,
        "a tick edge in the first cycle after the chain reset set no cause");
  CHECK(bench.axis().beats().size() >= 1 && bench.axis().beats().back() == offered,
        "the held beat was not the one taken after the soft reset");
  const size_t taken = bench.axis().beats().size();
  bench.run(64);
  CHECK(dut.axis_tvalid == 0 && bench.axis().beats().size() == taken,
        "a new beat left the stream outside DATA_VALID");
  CHECK_EQ(bench.read(APD_CTRL), chain.control(), "CTRL after the soft resets");
  CHECK(dut.vga_gain == kResetVga || link.poll() != APD_STATE_IDLE, "vga_gain %u in IDLE",
        dut.vga_gain);
  chain.clear_causes();

  // RELINK WITH ENABLE KEPT
  if (!reacquire(link, setup, 0, "after the soft reset")) return;
  collect_and_check(link, setup, "after the soft reset");
}

}  // namespace

void test_port_resets(VerilatedContext* context, const TestSetup& setup, bool soft) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(setup.ready_probability);

  if (!link.bring_up(link.cycles(40.0))) return;
  if (!collect_and_check(link, setup, "before the reset")) return;
  if (soft) {
    soft_reset_ports(link, setup);
  } else {
    hardware_reset_ports(link, setup);
  }
  CHECK(bench.axis().valid_dropped() == 0 && bench.axis().data_changed() == 0,
        "stream handshake broken outside rst_n (%llu TVALID drops, %llu TDATA changes)",
        static_cast<unsigned long long>(bench.axis().valid_dropped()),
        static_cast<unsigned long long>(bench.axis().data_changed()));
}

namespace {

// Output pins of one cycle, packed
uint64_t pin_word(Vapd_top& dut) {
  return static_cast<uint64_t>(dut.vga_gain) | static_cast<uint64_t>(dut.axis_tvalid) << 8 |
         static_cast<uint64_t>(dut.axis_tdata) << 9 | static_cast<uint64_t>(dut.irq) << 17 |
         static_cast<uint64_t>(dut.apb_pready) << 18 |
         static_cast<uint64_t>(dut.apb_pslverr) << 19 |
         static_cast<uint64_t>(dut.apb_prdata) << 20;
}

// Records the pins of every cycle, or compares them with a recording
struct PinTrace {
  std::vector<uint64_t>* reference = nullptr;
  bool recording = true;
  uint64_t cycle = 0;
  uint64_t first_difference = 0;
  bool differs = false;

  static void monitor(TopBench& bench, void* self) {
    PinTrace& trace = *static_cast<PinTrace*>(self);
    const uint64_t word = pin_word(bench.dut());
    if (trace.recording) {
      trace.reference->push_back(word);
    } else if (!trace.differs &&
               (trace.cycle >= trace.reference->size() || (*trace.reference)[trace.cycle] != word)) {
      trace.differs = true;
      trace.first_difference = trace.cycle;
    }
    ++trace.cycle;
  }
};

// Runs cycles with a stand-in sample source. The saved generator resumes afterwards, so both
// runs see the same samples outside the window.
void run_with_samples(TopBench& bench, const IfGenerator& stand_in, uint64_t cycles) {
  const IfGenerator saved = bench.generator();
  bench.generator() = stand_in;
  bench.run(cycles);
  bench.generator() = saved;
}

// One run of the reset sequence. The only difference between the two runs is the source of
// adc_sample in the cycles where a reset holds the front end.
bool reset_sequence(TopBench& bench, ChainDriver& chain, Link& link, const IfGenerator& stand_in) {
  constexpr uint64_t kResetCycles = 24;

  // POWER-ON RESET
  bench.apb().abort();
  bench.set_reset(true);
  bench.run(1);
  run_with_samples(bench, stand_in, kResetCycles - 2);
  bench.run(1);
  bench.set_reset(false);
  bench.run(8);
  if (!chain.program()) return false;
  chain.enable(true);
  bench.run(link.cycles(2.0));

  // RST_N IN MID-TRAFFIC
  bench.apb().abort();
  bench.axis().forget();
  bench.set_reset(true);
  bench.run(1);
  run_with_samples(bench, stand_in, kResetCycles - 2);
  bench.run(1);
  bench.set_reset(false);
  bench.run(8);
  if (!chain.program()) return false;
  chain.enable(true);
  bench.run(link.cycles(2.0));

  // SOFT RESET IN MID-TRAFFIC
  // The first and last of the 18 held cycles keep the normal samples, because the chain
  // reset edges are not fixed to the cycle there.
  bench.write(APD_CTRL, chain.control() | APD_CTRL_SOFT_RESET_MASK);
  bench.run(1);
  run_with_samples(bench, stand_in, kChainHeldCycles - 2);
  bench.run(link.cycles(0.1));
  Report::get().note("state after the soft reset: %s", state_name(link.poll()));

  // RELINK
  return link.run_until(APD_STATE_DATA_VALID, link.cycles(40.0)) &&
         chain.collect(100, link.cycles(2.0));
}

}  // namespace

void test_adc_in_reset(VerilatedContext* context, const TestSetup& setup) {
  const int rand_seed = context->randSeed();
  std::vector<uint64_t> reference;
  reference.reserve(static_cast<size_t>(link_number("expected_cycles", 12e6)));
  uint64_t reached_cycle[2] = {0, 0};

  // Full-scale noise far off the IF for the hostile run, the same signal for the quiet one
  SignalConfig hostile = setup.signal;
  hostile.noise_rms = 8000.0;
  hostile.cn0_dbhz = 90.0;
  hostile.if_frequency = 41e6;
  const std::vector<uint8_t> code = make_code(setup.code);

  for (int run = 0; run < 2; ++run) {
    // Same random initial state in both runs. A model can only join its context at time zero.
    context->time(0);
    context->randSeed(rand_seed);
    TopBench bench(context, setup.signal, code, setup.seed);
    SpeedGuard speed(bench);
    bench.watchdog().arm(setup.max_cycles);
    ChainDriver chain(bench, setup);
    Link link(bench, chain, setup);
    bench.axis().set_ready_probability(setup.ready_probability);
    PinTrace trace;
    trace.reference = &reference;
    trace.recording = run == 0;
    bench.set_monitor(&PinTrace::monitor, &trace);

    const IfGenerator stand_in =
        run == 0 ? bench.generator() : IfGenerator(hostile, code, setup.seed ^ 0x5a5aull);
    const bool reached = reset_sequence(bench, chain, link, stand_in);
    reached_cycle[run] = bench.cycle();
    Report::get().note("%s samples in reset: DATA_VALID %s, %llu cycles", run ? "hostile" : "signal",
                       reached ? "reached" : "not reached",
                       static_cast<unsigned long long>(bench.cycle()));
    if (!CHECK(reached, "DATA_VALID and 100 symbols not reached after the resets")) return;
    if (run == 1) {
      CHECK(!trace.differs, "output pins differ from cycle %llu on when adc_sample changes only "
            "while a reset holds the front end",
            static_cast<unsigned long long>(trace.first_difference));
      CHECK(reached_cycle[0] == reached_cycle[1], "runs ended at cycles %llu and %llu",
            static_cast<unsigned long long>(reached_cycle[0]),
            static_cast<unsigned long long>(reached_cycle[1]));
    }
  }
}

}  // namespace apd
