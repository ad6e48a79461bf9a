#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "chain_driver.h"
#include "options.h"
#include "registers.h"
#include "top_bench.h"
#include "top_tests.h"

namespace apd {

bool load_link_setup(const Plusargs& args, const std::string& cases, uint64_t seed,
                     TestSetup& setup, std::string& error);

// Test options given as plusargs
void set_link_args(const Plusargs* args);
double link_number(const char* key, double fallback);
std::string link_text(const char* key, const std::string& fallback);

// Prints the simulation speed however the test ends
struct SpeedGuard {
  explicit SpeedGuard(const TopBench& bench) : bench(bench) {}
  ~SpeedGuard() { bench.print_speed(); }
  const TopBench& bench;
};

int64_t sign_extend(uint64_t value, unsigned bits);

// Status snapshot taken by one CTRL.SNAPSHOT write
struct Probe {
  uint64_t cycle = 0;
  unsigned state = 0;
  uint32_t events = 0;
  int32_t doppler = 0;      // CR_DOPPLER word
  int64_t rate = 0;         // CG_RATE, total code rate offset
  int64_t integrator = 0;   // DLL_INTEGRATOR
};

struct StateChange {
  uint64_t cycle;  // setup cycle of the read that first saw the state
  unsigned state;
};

// Receive-state log kept by polling RX_STATE
class Link {
 public:
  Link(TopBench& bench, ChainDriver& chain, const TestSetup& setup)
      : bench_(bench), chain_(chain), setup_(setup) {}

  TopBench& bench() { return bench_; }
  ChainDriver& chain() { return chain_; }

  double milliseconds(uint64_t cycles) const {
    return cycles / setup_.signal.sample_rate * 1e3;
  }
  uint64_t cycles(double milliseconds) const {
    return static_cast<uint64_t>(milliseconds * 1e-3 * setup_.signal.sample_rate);
  }
  double now_ms() const { return milliseconds(bench_.cycle()); }

  unsigned poll();
  unsigned state() const { return state_; }
  const std::vector<StateChange>& changes() const { return changes_; }
  bool visited(unsigned state, size_t from = 0) const;

  // Polls every interval cycles until the state reads target
  bool run_until(unsigned target, uint64_t budget, uint64_t interval = 512);
  // Polls for the given time, returns false on the first state outside [low, high]
  bool hold(uint64_t cycles, unsigned low, unsigned high, uint64_t interval = 2048);

  // Hardware reset, program, clear causes, enable, wait for DATA_VALID
  bool bring_up(uint64_t budget);

  uint32_t events() { return bench_.read(APD_RX_EVENTS); }
  uint32_t dropouts() {
    return APD_GET(bench_.read(APD_DROPOUT_COUNT), APD_DROPOUT_COUNT_DROPOUTS);
  }
  uint32_t timeouts() {
    return APD_GET(bench_.read(APD_DROPOUT_COUNT), APD_DROPOUT_COUNT_TIMEOUTS);
  }

  // Latches the snapshot and reads the state, events, Doppler word and code rates
  Probe probe();

  // Writes one field of a shadow register, keeping the rest
  void write_field(uint32_t address, uint32_t mask, uint32_t value);
  bool apply();  // true when accepted

 private:
  TopBench& bench_;
  ChainDriver& chain_;
  const TestSetup& setup_;
  unsigned state_ = 0xff;
  std::vector<StateChange> changes_;
};

void test_unmodulated(VerilatedContext* context, const TestSetup& setup);
void test_plain_tone(VerilatedContext* context, const TestSetup& setup);
void test_dropout(VerilatedContext* context, const TestSetup& setup);
void test_phase_steps(VerilatedContext* context, const TestSetup& setup);
void test_unaligned_data(VerilatedContext* context, const TestSetup& setup);
void test_interrupts(VerilatedContext* context, const TestSetup& setup);
void test_apply_states(VerilatedContext* context, const TestSetup& setup);
void test_telemetry(VerilatedContext* context, const TestSetup& setup);
void test_retune(VerilatedContext* context, const TestSetup& setup);
void test_port_resets(VerilatedContext* context, const TestSetup& setup, bool soft);
void test_reacquisition(VerilatedContext* context, const TestSetup& setup);
void test_telemetry_level(VerilatedContext* context, const TestSetup& setup);
void test_irq_races(VerilatedContext* context, const TestSetup& setup);
void test_adc_in_reset(VerilatedContext* context, const TestSetup& setup);
void test_fade_reacq(VerilatedContext* context, const TestSetup& setup);
void test_antenna_switch(VerilatedContext* context, const TestSetup& setup);
void test_relay_switch(VerilatedContext* context, const TestSetup& setup);
void test_dropout_apply(VerilatedContext* context, const TestSetup& setup);
void test_aid_ratio_apply(VerilatedContext* context, const TestSetup& setup);

}  // namespace apd
