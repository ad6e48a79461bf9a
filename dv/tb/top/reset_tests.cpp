#include <cstdio>

#include "chain_driver.h"
#include "registers.h"
#include "top_bench.h"
#include "top_tests.h"

namespace apd {

namespace {

constexpr uint32_t kResetVga = 128;
constexpr size_t kSymbolsPerPhase = 300;
constexpr unsigned kFirstAccessWaitStates = 3;  // two-flop reset synchronizer
constexpr uint32_t kShadowMarker = APD_FE_SETTLE_RESET ^ 0x5a5u;  // never applied

struct SpeedGuard {
  explicit SpeedGuard(const TopBench& bench) : bench(bench) {}
  ~SpeedGuard() { bench.print_speed(); }
  const TopBench& bench;
};

// Stalls the sink until a beat is on offer with a few more queued behind it
bool queue_beats(TopBench& bench, unsigned level, uint64_t budget) {
  bench.axis().stall(true);
  const uint64_t start = bench.cycle();
  while (bench.cycle() - start < budget) {
    bench.run(256);
    if (APD_GET(bench.read(APD_FIFO_STATUS), APD_FIFO_STATUS_LEVEL) >= level) return true;
  }
  return false;
}

// Every port during rst_n low, per the reset table of the interface note
void check_ports_in_reset(TopBench& bench, uint64_t cycles) {
  Vapd_top& dut = bench.dut();
  uint64_t bad_vga = 0, bad_apb = 0, bad_stream = 0, bad_irq = 0;
  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    bench.tick();
    bad_vga += dut.vga_gain != kResetVga ? 1 : 0;
    bad_apb += (dut.apb_pready || dut.apb_pslverr || dut.apb_prdata) ? 1 : 0;
    bad_stream += (dut.axis_tvalid || dut.axis_tdata) ? 1 : 0;
    bad_irq += dut.irq ? 1 : 0;
  }
  CHECK(bad_vga == 0, "vga_gain differs from %u in %llu reset cycles", kResetVga,
        static_cast<unsigned long long>(bad_vga));
  CHECK(bad_apb == 0, "APB outputs not low and zero in %llu reset cycles",
        static_cast<unsigned long long>(bad_apb));
  CHECK(bad_stream == 0, "axis_tvalid or axis_tdata nonzero in %llu reset cycles",
        static_cast<unsigned long long>(bad_stream));
  CHECK(bad_irq == 0, "irq high in %llu reset cycles", static_cast<unsigned long long>(bad_irq));
}

void check_register_reset(TopBench& bench) {
  size_t wrong = 0;
  for (const ConfigRegister& reg : config_registers()) {
    const uint32_t shadow = bench.read(reg.address);
    const uint32_t active = bench.read(reg.address + APD_ACTIVE_OFFSET);
    if (shadow != reg.reset || active != reg.reset) {
      if (wrong < 4) {
        std::printf("%s after reset: shadow 0x%08x, active 0x%08x, expected 0x%08x\n", reg.name,
                    shadow, active, reg.reset);
      }
      ++wrong;
    }
  }
  CHECK(wrong == 0, "%zu configuration registers differ from their reset values", wrong);
  CHECK_EQ(bench.read(APD_CTRL), 0u, "CTRL after reset");
  CHECK_EQ(bench.read(APD_IRQ_STATUS), 0u, "IRQ_STATUS after reset");
  CHECK_EQ(bench.read(APD_IRQ_ENABLE), 0u, "IRQ_ENABLE after reset");
  CHECK_EQ(bench.read(APD_RX_STATE), 0u, "RX_STATE after reset");
  CHECK_EQ(bench.read(APD_FIFO_STATUS), 0u, "FIFO_STATUS after reset");
  CHECK_EQ(bench.read(APD_SYMBOL_COUNT), 0u, "SYMBOL_COUNT after reset");
  CHECK_EQ(bench.read(APD_OVERFLOW_COUNT), 0u, "OVERFLOW_COUNT after reset");
  CHECK_EQ(bench.read(APD_CR_DOPPLER), 0u, "CR_DOPPLER snapshot after reset");
}

void hardware_reset_case(TopBench& bench) {
  Vapd_top& dut = bench.dut();

  // A shadow value that differs from reset shows that the reset acted
  bench.write(APD_FE_SETTLE, kShadowMarker);
  bench.write(APD_IRQ_ENABLE, APD_IRQ_ALL);

  // A read in its access phase when rst_n falls is abandoned
  bench.apb().start_read(APD_FE_SETTLE);
  bench.tick();
  bench.set_reset(true);
  bench.axis().forget();
  check_ports_in_reset(bench, 24);
  CHECK(bench.apb().busy(), "a read stalled by rst_n completed during reset");
  bench.apb().abort();

  // A tick edge during rst_n must leave no cause and no snapshot
  bench.set_tick_input(true);
  check_ports_in_reset(bench, 4);
  bench.set_tick_input(false);
  check_ports_in_reset(bench, 11);

  // Setup phase in the last reset cycle puts the access phase in the
  // first cycle after the release
  bench.apb().start_read(APD_FE_SETTLE);
  bench.tick();
  bench.set_reset(false);
  while (bench.apb().busy()) bench.tick();
  const ApbTransfer& first = bench.apb().last();
  Report::get().note("first access after rst_n release: %u wait states, data 0x%08x, error %d",
                     first.wait_states, first.data, first.error ? 1 : 0);
  CHECK(first.wait_states == kFirstAccessWaitStates,
        "access in the first cycle after rst_n got %u wait states, not %u", first.wait_states,
        kFirstAccessWaitStates);
  CHECK(!first.error && first.data == APD_FE_SETTLE_RESET,
        "first access after rst_n read 0x%08x (error %d), expected reset value 0x%08x",
        first.data, first.error ? 1 : 0, APD_FE_SETTLE_RESET);

  check_register_reset(bench);
  CHECK(dut.axis_tvalid == 0, "axis_tvalid high after rst_n");
  CHECK(dut.vga_gain == kResetVga, "vga_gain %u in IDLE after rst_n", dut.vga_gain);
}

void soft_reset_case(TopBench& bench, ChainDriver& chain) {
  Vapd_top& dut = bench.dut();
  const std::map<uint32_t, uint32_t> words = chain.design_words();
  bench.write(APD_FE_SETTLE, kShadowMarker);

  // A cause pending and enabled keeps irq high through the soft reset
  bench.write(APD_IRQ_ENABLE, APD_IRQ_DATA_VALID);
  bench.run(2);
  const uint32_t causes_before = bench.read(APD_IRQ_STATUS);
  CHECK(causes_before & APD_IRQ_DATA_VALID, "IRQ_STATUS.DATA_VALID not set in DATA_VALID");
  CHECK(dut.irq == 1, "irq low with DATA_VALID pending and enabled");

  const uint8_t offered = dut.axis_tdata;
  CHECK(dut.axis_tvalid == 1, "no beat on offer before the soft reset");

  // Back-to-back reads of CTRL from the write on; each read sees the state
  // of its setup cycle
  bench.write(APD_CTRL, APD_CTRL_ENABLE_MASK | APD_CTRL_SOFT_RESET_MASK);
  const uint64_t write_edge = bench.cycle();
  int64_t first_high = -1, last_high = -1;
  uint32_t slow = 0, errors = 0, lost_beat = 0, irq_changed = 0, vga_off = 0;
  while (bench.cycle() < write_edge + 48) {
    bench.apb().start_read(APD_CTRL);
    const uint64_t setup_cycle = bench.cycle();
    while (bench.apb().busy()) {
      // A tick edge while the chain is held takes a snapshot as usual
      bench.set_tick_input(bench.cycle() >= write_edge + 4 && bench.cycle() < write_edge + 8);
      bench.tick();
      lost_beat += (dut.axis_tvalid != 1 || dut.axis_tdata != offered) ? 1 : 0;
      irq_changed += dut.irq != 1 ? 1 : 0;
      if (bench.cycle() > write_edge + 2 && bench.cycle() < write_edge + 17) {
        vga_off += dut.vga_gain != kResetVga ? 1 : 0;
      }
    }
    const ApbTransfer& read = bench.apb().last();
    slow += read.wait_states != 0 ? 1 : 0;
    errors += read.error ? 1 : 0;
    if (read.data & APD_CTRL_SOFT_RESET_MASK) {
      if (first_high < 0) first_high = static_cast<int64_t>(setup_cycle - write_edge);
      last_high = static_cast<int64_t>(setup_cycle - write_edge);
    }
  }
  Report::get().note("CTRL.SOFT_RESET read 1 in setup cycles %lld to %lld after the write",
                     static_cast<long long>(first_high), static_cast<long long>(last_high));
  CHECK(slow == 0 && errors == 0, "%u reads around the soft reset were stalled, %u errored", slow,
        errors);
  CHECK(first_high >= 0 && first_high <= 1, "CTRL.SOFT_RESET not 1 in the cycle after the write");
  CHECK(last_high >= 17 && last_high <= 20,
        "CTRL.SOFT_RESET last read 1 %lld cycles after the write, expected 18 to 19",
        static_cast<long long>(last_high));
  CHECK(lost_beat == 0, "the beat on offer changed or vanished in %u cycles of the soft reset",
        lost_beat);
  CHECK(irq_changed == 0, "irq changed in %u cycles of the soft reset", irq_changed);
  CHECK(vga_off == 0, "vga_gain left %u in %u cycles while the chain was held", kResetVga,
        vga_off);

  // STATE RIGHT AFTER THE SOFT RESET
  const uint32_t fifo = bench.read(APD_FIFO_STATUS);
  CHECK(APD_GET(fifo, APD_FIFO_STATUS_LEVEL) == 1 && APD_GET(fifo, APD_FIFO_STATUS_OFFERED) == 1,
        "FIFO_STATUS 0x%08x after the soft reset, expected only the offered beat", fifo);
  CHECK_EQ(bench.read(APD_IRQ_STATUS), causes_before | APD_IRQ_TICK,
           "IRQ_STATUS after the soft reset with a tick edge inside it");
  CHECK_EQ(bench.read(APD_CR_DOPPLER), 0u, "CR_DOPPLER snapshot taken while the chain was held");
  CHECK_EQ(bench.read(APD_ACQ_COUNTS), 0u, "ACQ_COUNTS snapshot taken while the chain was held");
  CHECK_EQ(bench.read(APD_CTRL), APD_CTRL_ENABLE_MASK, "CTRL after the soft reset");
  CHECK_EQ(bench.read(APD_CR_SWEEP_LOW + APD_ACTIVE_OFFSET), words.at(APD_CR_SWEEP_LOW),
           "active CR_SWEEP_LOW kept through the soft reset");
  CHECK_EQ(bench.read(APD_FE_SETTLE), kShadowMarker,
           "shadow FE_SETTLE kept through the soft reset");
  CHECK_EQ(bench.read(APD_IRQ_ENABLE), APD_IRQ_DATA_VALID, "IRQ_ENABLE kept through the soft reset");
  const unsigned state = chain.state();
  CHECK(state <= APD_STATE_PN_SEARCH, "receive state %s right after the soft reset",
        state_name(state));

  // The held beat comes out first
  const size_t beats_before = bench.axis().beats().size();
  bench.axis().stall(false);
  bench.run(32);
  CHECK(bench.axis().beats().size() == beats_before + 1 && bench.axis().beats().back() == offered,
        "the first beat after the soft reset is not the one on offer");
  bench.run(2);
  CHECK(dut.axis_tvalid == 0, "another beat is on offer right after the held one");
}

}  // namespace

void test_reset(VerilatedContext* context, const TestSetup& setup, bool soft) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  bench.axis().set_ready_probability(setup.ready_probability);
  const double symbol_cycles = setup.signal.sample_rate / setup.signal.symbol_rate;
  const uint64_t phase_budget = static_cast<uint64_t>((kSymbolsPerPhase + 100) * symbol_cycles * 2);
  const uint64_t acquire_budget = setup.max_cycles / 3;

  // FIRST ACQUISITION
  bench.hardware_reset(20);
  bench.run(8);
  if (!chain.program()) return;
  chain.clear_causes();
  chain.enable(true);
  if (!CHECK(chain.wait_for_state(APD_STATE_DATA_VALID, acquire_budget),
             "DATA_VALID not reached before the reset")) {
    return;
  }
  if (!chain.collect_checked(kSymbolsPerPhase, phase_budget, "before the reset")) return;
  chain.check_symbols(0, chain.decisions().size(), "before the reset");

  // RESET IN MID-TRAFFIC
  if (!CHECK(queue_beats(bench, 4, static_cast<uint64_t>(12 * symbol_cycles)),
             "the FIFO did not fill behind a stalled sink")) {
    return;
  }
  if (soft) {
    soft_reset_case(bench, chain);
  } else {
    hardware_reset_case(bench);
    bench.axis().stall(false);
    if (!chain.program()) return;
    chain.clear_causes();
    chain.enable(true);
  }

  // REACQUISITION
  chain.forget_beats();
  const bool reached = chain.wait_for_state(APD_STATE_DATA_VALID, acquire_budget);
  CHECK(reached, "DATA_VALID not reached again after the %s reset", soft ? "soft" : "hardware");
  if (!reached) return;
  const size_t early = chain.decisions().size();
  CHECK(early <= 2, "%zu soft symbols arrived before DATA_VALID was seen", early);
  if (!chain.collect_checked(kSymbolsPerPhase, phase_budget, "after the reset")) return;
  chain.check_symbols(early, chain.decisions().size(), "after the reset");
  CHECK(bench.axis().valid_dropped() == 0 && bench.axis().data_changed() == 0,
        "stream protocol broken outside reset (%llu TVALID drops, %llu TDATA changes)",
        static_cast<unsigned long long>(bench.axis().valid_dropped()),
        static_cast<unsigned long long>(bench.axis().data_changed()));
}

}  // namespace apd
