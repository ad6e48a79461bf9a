#include <cstdio>
#include <set>

#include "chain_driver.h"
#include "registers.h"
#include "rng.h"
#include "top_bench.h"
#include "top_tests.h"

namespace apd {

namespace {

struct SpeedGuard {
  explicit SpeedGuard(const TopBench& bench) : bench(bench) {}
  ~SpeedGuard() { bench.print_speed(); }
  const TopBench& bench;
};

const uint32_t kControlReadOnly[] = {APD_ID,           APD_RX_STATE,      APD_RX_EVENTS,
                                     APD_FIFO_STATUS,  APD_SYMBOL_COUNT,  APD_OVERFLOW_COUNT,
                                     APD_DROPOUT_COUNT};

// PREADY and PSLVERR outside an access phase
struct PinMonitor {
  uint64_t stray_ready = 0;
  uint64_t stray_error = 0;

  static void check(TopBench& bench, void* context) {
    PinMonitor& self = *static_cast<PinMonitor*>(context);
    Vapd_top& dut = bench.dut();
    const bool access = dut.apb_psel && dut.apb_penable;
    if (dut.apb_pready && !access) ++self.stray_ready;
    if (dut.apb_pslverr && !(access && dut.apb_pready)) ++self.stray_error;
  }
};

std::set<uint32_t> mapped_addresses() {
  std::set<uint32_t> mapped = {APD_CTRL, APD_APPLY, APD_IRQ_STATUS, APD_IRQ_ENABLE};
  for (uint32_t address : kControlReadOnly) mapped.insert(address);
  for (const StatusRegister& reg : status_registers()) mapped.insert(reg.address);
  for (const ConfigRegister& reg : config_registers()) {
    mapped.insert(reg.address);
    mapped.insert(reg.address + APD_ACTIVE_OFFSET);
  }
  return mapped;
}

void check_reset_values(TopBench& bench) {
  size_t wrong = 0;
  for (const ConfigRegister& reg : config_registers()) {
    const uint32_t shadow = bench.read(reg.address);
    const uint32_t active = bench.read(reg.address + APD_ACTIVE_OFFSET);
    if (shadow != reg.reset || active != reg.reset) {
      std::printf("%s: shadow 0x%08x, active 0x%08x, reset value 0x%08x\n", reg.name, shadow,
                  active, reg.reset);
      ++wrong;
    }
  }
  CHECK(wrong == 0, "%zu configuration registers differ from their documented reset values",
        wrong);

  size_t nonzero = 0;
  for (const StatusRegister& reg : status_registers()) {
    const uint32_t value = bench.read(reg.address);
    if (value != 0) {
      std::printf("%s reads 0x%08x before the first snapshot\n", reg.name, value);
      ++nonzero;
    }
  }
  CHECK(nonzero == 0, "%zu status snapshot registers nonzero before the first snapshot", nonzero);

  CHECK_EQ(bench.read(APD_CTRL), 0u, "CTRL reset value");
  CHECK_EQ(bench.read(APD_APPLY), 0u, "APPLY reads");
  CHECK(!bench.last_transfer().error, "read of APPLY returned PSLVERR");
  CHECK_EQ(bench.read(APD_IRQ_STATUS), 0u, "IRQ_STATUS reset value");
  CHECK_EQ(bench.read(APD_IRQ_ENABLE), 0u, "IRQ_ENABLE reset value");
  CHECK_EQ(bench.read(APD_RX_STATE), 0u, "RX_STATE once the chain is out of reset");
  CHECK_EQ(bench.read(APD_RX_EVENTS), 0u, "RX_EVENTS in IDLE");
  CHECK_EQ(bench.read(APD_FIFO_STATUS), 0u, "FIFO_STATUS reset value");
  CHECK_EQ(bench.read(APD_SYMBOL_COUNT), 0u, "SYMBOL_COUNT reset value");
  CHECK_EQ(bench.read(APD_OVERFLOW_COUNT), 0u, "OVERFLOW_COUNT reset value");
  CHECK_EQ(bench.read(APD_DROPOUT_COUNT), 0u, "DROPOUT_COUNT reset value");
  const uint32_t id = bench.read(APD_ID);
  CHECK(!bench.last_transfer().error && bench.read(APD_ID) == id, "ID read is not stable");
  Report::get().note("ID reads 0x%08x", id);
}

void check_unmapped(TopBench& bench) {
  const std::set<uint32_t> mapped = mapped_addresses();
  size_t read_faults = 0, write_faults = 0, unmapped = 0;
  for (uint32_t address = 0; address < 0x1000; address += 4) {
    if (mapped.count(address)) continue;
    ++unmapped;
    bool error = false;
    const uint32_t data = bench.read(address, &error);
    if (!error || data != 0) {
      if (read_faults < 4) std::printf("read of unmapped 0x%03x: data 0x%08x, error %d\n", address,
                                       data, error ? 1 : 0);
      ++read_faults;
    }
    if (bench.write(address, 0xffffffffu)) {
      if (write_faults < 4) std::printf("write of unmapped 0x%03x completed without error\n", address);
      ++write_faults;
    }
  }
  Report::get().note("%zu unmapped word addresses probed", unmapped);
  CHECK(read_faults == 0, "%zu unmapped reads without PSLVERR or with nonzero data", read_faults);
  CHECK(write_faults == 0, "%zu unmapped writes without PSLVERR", write_faults);
}

void check_read_only(TopBench& bench) {
  std::vector<uint32_t> addresses(std::begin(kControlReadOnly), std::end(kControlReadOnly));
  for (const StatusRegister& reg : status_registers()) addresses.push_back(reg.address);
  for (const ConfigRegister& reg : config_registers()) {
    addresses.push_back(reg.address + APD_ACTIVE_OFFSET);
  }
  size_t accepted = 0, changed = 0;
  for (uint32_t address : addresses) {
    const uint32_t before = bench.read(address);
    if (bench.write(address, ~before)) ++accepted;
    if (bench.read(address) != before) {
      std::printf("read-only 0x%03x changed from 0x%08x\n", address, before);
      ++changed;
    }
  }
  CHECK(accepted == 0, "%zu writes to read-only registers completed without PSLVERR", accepted);
  CHECK(changed == 0, "%zu read-only registers changed under a write", changed);
}

void check_read_write(TopBench& bench, Rng& rng) {
  size_t wrong = 0, refused = 0;
  for (const ConfigRegister& reg : config_registers()) {
    const uint32_t patterns[] = {0xffffffffu, 0u, 0xa5a5a5a5u, 0x5a5a5a5au,
                                 static_cast<uint32_t>(rng.next())};
    for (uint32_t pattern : patterns) {
      if (!bench.write(reg.address, pattern)) ++refused;
      const uint32_t back = bench.read(reg.address);
      if (back != (pattern & reg.writable)) {
        if (wrong < 4) std::printf("%s: wrote 0x%08x, read 0x%08x, writable 0x%08x\n", reg.name,
                                   pattern, back, reg.writable);
        ++wrong;
      }
    }

    // Byte lanes and ignored address bits
    bench.write(reg.address, 0);
    bench.write(reg.address | 3u, 0xffffffffu, 0x5);
    const uint32_t lanes = bench.read(reg.address);
    if (lanes != (0x00ff00ffu & reg.writable)) {
      if (wrong < 4) std::printf("%s: lane write 0x5 read 0x%08x\n", reg.name, lanes);
      ++wrong;
    }
    if (!bench.write(reg.address, 0xffffffffu, 0)) ++refused;
    if (bench.read(reg.address) != lanes) ++wrong;

    const uint32_t active = bench.read(reg.address + APD_ACTIVE_OFFSET);
    if (active != reg.reset) {
      std::printf("%s: active set moved to 0x%08x without an apply\n", reg.name, active);
      ++wrong;
    }
    bench.write(reg.address, reg.reset);
  }
  CHECK(refused == 0, "%zu shadow writes returned PSLVERR", refused);
  CHECK(wrong == 0, "%zu shadow read-back, byte-lane or active-set mismatches", wrong);

  bench.write(APD_IRQ_ENABLE, 0xffffffffu);
  CHECK_EQ(bench.read(APD_IRQ_ENABLE), APD_IRQ_ALL, "IRQ_ENABLE after writing all ones");
  bench.write(APD_IRQ_ENABLE, 0);
  CHECK_EQ(bench.read(APD_IRQ_ENABLE), 0u, "IRQ_ENABLE after writing zero");

  // pprot is ignored
  ApbTransfer privileged;
  privileged.address = APD_FE_SETTLE;
  privileged.prot = 7;
  bench.apb().start(privileged);
  while (bench.apb().busy()) bench.tick();
  CHECK(!bench.apb().last().error && bench.apb().last().data == APD_FE_SETTLE_RESET,
        "read with pprot 7 returned 0x%08x, error %d", bench.apb().last().data,
        bench.apb().last().error ? 1 : 0);
}

// A changed structural field outside IDLE refuses the whole apply
void check_apply(TopBench& bench, ChainDriver& chain) {
  // APPLY IN IDLE
  std::map<uint32_t, uint32_t> pattern;
  for (const ConfigRegister& reg : config_registers()) {
    pattern[reg.address] = (reg.reset ^ 0x00010001u) & reg.writable;
    bench.write(reg.address, pattern[reg.address]);
  }
  bench.write(APD_APPLY, APD_APPLY_GO_MASK);
  size_t wrong = 0;
  for (const auto& entry : pattern) {
    wrong += bench.read(entry.first + APD_ACTIVE_OFFSET) != entry.second ? 1 : 0;
  }
  CHECK(wrong == 0, "%zu active registers differ from the shadow after an apply in IDLE", wrong);
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_APPLY_ERROR) == 0, "apply in IDLE was refused");

  // DESIGN POINT, THEN ENABLE
  CHECK(chain.program(), "design point apply failed");
  bench.write(APD_IRQ_ENABLE, APD_IRQ_APPLY_ERROR);
  chain.enable(true);
  CHECK_EQ(bench.read(APD_CTRL), APD_CTRL_ENABLE_MASK, "CTRL after writing ENABLE");
  bench.run(64);
  const unsigned running = chain.state();
  CHECK(running != APD_STATE_IDLE, "state still IDLE after enable");

  const uint32_t runtime_address = APD_FE_AGC;
  const uint32_t runtime_active = bench.read(runtime_address + APD_ACTIVE_OFFSET);
  const uint32_t runtime_new = field_put(runtime_active, APD_FE_AGC_AGC_SHIFT_MASK,
                                         field_get(runtime_active, APD_FE_AGC_AGC_SHIFT_MASK) ^ 1u);
  size_t tried = 0;
  for (const ConfigRegister& reg : config_registers()) {
    if (reg.structural == 0) continue;
    ++tried;
    const uint32_t active = bench.read(reg.address + APD_ACTIVE_OFFSET);
    const uint32_t lowest = reg.structural & (~reg.structural + 1u);
    bench.write(reg.address, active ^ lowest);
    bench.write(runtime_address, runtime_new);
    bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
    bench.write(APD_APPLY, APD_APPLY_GO_MASK);
    const uint32_t causes = bench.read(APD_IRQ_STATUS);
    const bool irq_pin = bench.dut().irq != 0;
    CHECK(causes & APD_IRQ_APPLY_ERROR, "structural change of %s outside IDLE was not refused",
          reg.name);
    CHECK(irq_pin, "irq low with APPLY_ERROR pending and enabled (%s)", reg.name);
    CHECK_EQ(bench.read(reg.address + APD_ACTIVE_OFFSET), active, "refused structural field");
    CHECK_EQ(bench.read(runtime_address + APD_ACTIVE_OFFSET), runtime_active,
             "run-time field copied by a refused apply");
    CHECK_EQ(bench.read(reg.address), active ^ lowest, "shadow kept after a refused apply");
    bench.write(reg.address, active);
    bench.write(runtime_address, runtime_active);
  }
  Report::get().note("refused applies checked on %zu structural registers in state %s", tried,
                     state_name(running));

  // RUN-TIME ONLY APPLY IS TAKEN
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
  bench.write(runtime_address, runtime_new);
  bench.write(APD_APPLY, APD_APPLY_GO_MASK);
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_APPLY_ERROR) == 0,
        "apply of a run-time field outside IDLE was refused");
  CHECK_EQ(bench.read(runtime_address + APD_ACTIVE_OFFSET), runtime_new,
           "run-time field after an apply outside IDLE");
  bench.write(APD_IRQ_STATUS, APD_IRQ_APPLY_ERROR);
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_APPLY_ERROR) == 0,
        "IRQ_STATUS.APPLY_ERROR not cleared by a write of 1");
  bench.run(2);
  CHECK(bench.dut().irq == 0, "irq high with APPLY_ERROR cleared and only it enabled");

  // STRUCTURAL APPLY ONCE BACK IN IDLE
  chain.enable(false);
  CHECK(chain.wait_for_state(APD_STATE_IDLE, 4096), "state did not return to IDLE on disable");
  const uint32_t period = bench.read(APD_CG_PERIOD + APD_ACTIVE_OFFSET);
  bench.write(APD_CG_PERIOD, period - 2);
  bench.write(APD_APPLY, APD_APPLY_GO_MASK);
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_APPLY_ERROR) == 0,
        "structural apply in IDLE was refused");
  CHECK_EQ(bench.read(APD_CG_PERIOD + APD_ACTIVE_OFFSET), period - 2, "period applied in IDLE");
}

}  // namespace

void test_apb_basic(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Rng rng(setup.seed, "apb.patterns");
  PinMonitor pins;
  bench.set_monitor(&PinMonitor::check, &pins);

  bench.hardware_reset(20);
  bench.run(8);
  check_reset_values(bench);
  check_unmapped(bench);
  check_read_only(bench);
  check_read_write(bench, rng);
  check_apply(bench, chain);

  CHECK(pins.stray_ready == 0, "PREADY high in %llu cycles outside an access phase",
        static_cast<unsigned long long>(pins.stray_ready));
  CHECK(pins.stray_error == 0, "PSLVERR high in %llu cycles without PREADY in an access phase",
        static_cast<unsigned long long>(pins.stray_error));
  Report::get().note("%llu APB transfers completed",
                     static_cast<unsigned long long>(bench.apb().completed()));
}

}  // namespace apd
