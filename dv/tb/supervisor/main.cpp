#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>

#include "Vapd_tb_supervisor.h"
#include "check.h"
#include "esn0_bias.h"
#include "options.h"
#include "rng.h"
#include "supervisor_model.h"
#include "verilated.h"

namespace {

using apd::SupervisorConfig;
using apd::SupervisorInputs;
using apd::SupervisorModel;
using apd::SupervisorOutputs;

constexpr uint64_t kUnit = 1ull << 16;  // timeout unit in cycles

class Bench {
 public:
  explicit Bench(uint64_t watchdog) : dut_(std::make_unique<Vapd_tb_supervisor>()), watchdog_(watchdog) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    apply_inputs();
    dut_->eval();
    for (int index = 0; index < 3; ++index) clock();
    dut_->rst_n = 1;
    dut_->eval();
    model.reset();
  }

  Vapd_tb_supervisor& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }

  SupervisorInputs inputs;
  SupervisorConfig config;
  SupervisorModel model;
  uint64_t mismatches = 0;

  // Compares the registered outputs with the model, then takes one clock edge
  void step() {
    apply_inputs();
    dut_->eval();
    compare();
    model.step(inputs, config);
    clock();
    if (watchdog_.expired(cycle_)) {
      apd::Report::get().fail("watchdog expired at cycle %llu", (unsigned long long)cycle_);
      std::exit(apd::Report::get().finish());
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t index = 0; index < cycles; ++index) step();
  }

  // Runs until the state reads the given one, or fails after the limit
  bool run_until_state(int state, uint64_t limit) {
    for (uint64_t index = 0; index < limit; ++index) {
      if (dut_->state == state) return true;
      step();
    }
    return dut_->state == state;
  }

 private:
  void apply_inputs() {
    dut_->enable = inputs.enable;
    dut_->events = inputs.events.packed();
    dut_->hsym = inputs.hsym;
    dut_->doppler = inputs.doppler;
    dut_->timeout_agc = config.timeout_agc;
    dut_->timeout_pullin = config.timeout_pullin;
    dut_->timeout_sweep = config.timeout_sweep;
    dut_->timeout_cverify = config.timeout_cverify;
    dut_->timeout_ctrack = config.timeout_ctrack;
    dut_->timeout_symsync = config.timeout_symsync;
    dut_->eval_len = config.eval_len;
    dut_->dropout_count = config.dropout_count;
    dut_->reacq_enable = config.reacq_enable;
    dut_->reacq_window = config.reacq_window;
    dut_->timeout_reacq = config.timeout_reacq;
  }

  void clock() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
  }

  void compare() {
    const SupervisorOutputs expect = model.outputs(config);
    auto& dut = *dut_;
    const bool same = dut.state == expect.state && dut.entry == expect.entry &&
                      dut.dttl_restart == expect.dttl_restart && dut.fast_reacq == expect.fast_reacq &&
                      dut.locks_held == expect.locks_held &&
                      dut.coast == expect.coast && dut.window == expect.window &&
                      (!expect.fast_reacq || dut.stored_doppler == expect.stored_doppler) &&
                      dut.dropout == expect.dropout && dut.timeout == expect.timeout &&
                      dut.notrans == expect.notrans;
    if (!same) {
      ++mismatches;
      if (mismatches <= 5) {
        apd::Report::get().fail(
            "cycle %llu: state %s entry %d restart %d fast %d held %d coast %d dropout %d timeout %d "
            "notrans %d, model %s entry %d restart %d fast %d held %d coast %d dropout %d timeout %d "
            "notrans %d",
            (unsigned long long)cycle_, apd::state_name(dut.state), dut.entry, dut.dttl_restart,
            dut.fast_reacq, dut.locks_held, dut.coast, dut.dropout, dut.timeout, dut.notrans,
            apd::state_name(expect.state), expect.entry, expect.dttl_restart, expect.fast_reacq,
            expect.locks_held, expect.coast, expect.dropout, expect.timeout, expect.notrans);
      }
    }
  }

  std::unique_ptr<Vapd_tb_supervisor> dut_;
  apd::Watchdog watchdog_;
  uint64_t cycle_ = 0;
};

// All locks and levels of a healthy link
void healthy(SupervisorInputs& inputs) {
  auto& events = inputs.events;
  events.agc_settled = events.pn_lock = events.code_settled = events.timing_settled = true;
  events.carrier_prelock = events.carrier_lock = events.carrier_settled = true;
  events.symbol_lock = events.ambiguity_resolved = true;
}

void pulse(Bench& bench, bool apd::SupervisorEvents::*event) {
  bench.inputs.events.*event = true;
  bench.step();
  bench.inputs.events.*event = false;
}

// Strobes every 20 cycles while waiting
void run_strobed(Bench& bench, uint64_t cycles) {
  for (uint64_t index = 0; index < cycles; ++index) {
    bench.inputs.hsym = bench.cycle() % 20 == 0;
    bench.step();
  }
  bench.inputs.hsym = false;
}

// Takes the chain from IDLE to DATA_VALID with every lock held
void reach_data_valid(Bench& bench) {
  bench.inputs.enable = true;
  healthy(bench.inputs);
  bench.run(3);
  CHECK_EQ(bench.dut().state, apd::kPnSearch, "settled front end opens the search");
  pulse(bench, &apd::SupervisorEvents::acq_detect);
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  run_strobed(bench, 200);
  CHECK_EQ(bench.dut().state, apd::kDataValid, "healthy link reaches DATA_VALID");
}

// TESTS

// A timeout that keeps its state enters it again, with the entry strobe and a fresh prescaler,
// so the next timeout is again limit x 2^16 cycles later.
void test_timeout_reentry(Bench& bench) {
  auto& dut = bench.dut();
  bench.config.timeout_agc = 2;
  bench.config.timeout_symsync = 3;
  bench.config.timeout_ctrack = 1;
  bench.config.eval_len = 4;
  bench.config.dropout_count = 2;
  bench.inputs.enable = true;
  bench.step();
  CHECK(dut.state == apd::kAgcSettle && dut.entry, "enable enters AGC_SETTLE with entry");

  // AGC_SETTLE times out into itself three times
  for (int round = 0; round < 3; ++round) {
    uint64_t cycles = 0;
    do {
      bench.step();
      ++cycles;
    } while (!dut.timeout && cycles < 4 * kUnit);
    CHECK(cycles == 2 * kUnit, "AGC_SETTLE timeout %d after %llu cycles, expected %llu", round,
          (unsigned long long)cycles, (unsigned long long)(2 * kUnit));
    CHECK(dut.entry && dut.state == apd::kAgcSettle, "timeout %d re-enters AGC_SETTLE with entry",
          round);
  }

  // SYMBOL_SYNC with both locks held times out into itself, restarts the DTTL, keeps the state
  bench.inputs.events.agc_settled = true;
  bench.inputs.events.pn_lock = bench.inputs.events.code_settled = true;
  bench.inputs.events.timing_settled = true;
  bench.step();
  pulse(bench, &apd::SupervisorEvents::acq_detect);
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  bench.inputs.events.carrier_prelock = bench.inputs.events.carrier_lock = true;
  bench.inputs.events.carrier_settled = true;
  bench.inputs.hsym = true;
  CHECK(bench.run_until_state(apd::kSymbolSync, 40), "locks lead to SYMBOL_SYNC");
  bench.inputs.hsym = false;
  for (int round = 0; round < 2; ++round) {
    uint64_t cycles = 0;
    do {
      bench.inputs.hsym = bench.cycle() % 20 == 0;
      bench.step();
      ++cycles;
    } while (!dut.timeout && cycles < 5 * kUnit);
    CHECK(cycles == 3 * kUnit, "SYMBOL_SYNC timeout %d after %llu cycles", round,
          (unsigned long long)cycles);
    CHECK(dut.state == apd::kSymbolSync && !dut.entry && dut.dttl_restart && dut.notrans,
          "SYMBOL_SYNC timeout %d restarts the DTTL without entry and sets the flag", round);
  }

  // With carrier lock missing at a SYMBOL_SYNC timeout the state drops to CARRIER_SWEEP, with entry
  bench.config.dropout_count = 200;
  bench.config.eval_len = 200;
  bench.inputs.events.carrier_lock = false;
  uint64_t cycles = 0;
  do {
    bench.inputs.hsym = bench.cycle() % 20 == 0;
    bench.step();
    ++cycles;
  } while (!dut.timeout && cycles < 5 * kUnit);
  CHECK(dut.state == apd::kCarrierSweep && dut.entry && dut.dttl_restart,
        "SYMBOL_SYNC timeout without carrier lock enters CARRIER_SWEEP with entry (state %s)",
        apd::state_name(dut.state));
  CHECK_EQ(bench.mismatches, 0u, "model mismatches");
}

void test_fast_reacq(Bench& bench) {
  auto& dut = bench.dut();
  auto& events = bench.inputs.events;
  bench.config.timeout_reacq = 1;
  bench.config.timeout_sweep = 4;
  bench.config.eval_len = 2;
  bench.config.dropout_count = 2;
  bench.config.reacq_enable = true;
  bench.config.reacq_window = 6;
  bench.inputs.doppler = 0x00012345;
  reach_data_valid(bench);
  bench.inputs.doppler = 0xFFFE0000;  // changes after the store
  bench.inputs.events.pn_lock = false;
  run_strobed(bench, 200);
  CHECK(dut.state == apd::kPnVerify && dut.fast_reacq && dut.coast,
        "PN dropout out of DATA_VALID starts a fast pass in PN_VERIFY (state %s)",
        apd::state_name(dut.state));
  CHECK_EQ(dut.window, 6u, "window on the bundle");

  // Successful pass: verify, pull-in, pull-in from the stored Doppler, lock
  events.pn_lock = true;
  events.carrier_prelock = events.carrier_lock = false;
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  CHECK(dut.state == apd::kCodePullin && dut.fast_reacq && !dut.coast, "fast CODE_PULLIN");
  bench.step();
  CHECK(dut.state == apd::kCarrierSweep && dut.fast_reacq, "fast CARRIER_SWEEP");
  CHECK_EQ(dut.stored_doppler, 0x00012345u, "stored Doppler on the bundle");
  events.carrier_prelock = true;
  bench.run(2);
  CHECK(dut.state == apd::kCarrierVerify && dut.fast_reacq, "fast CARRIER_VERIFY");
  events.carrier_lock = true;
  bench.step();
  CHECK(dut.state == apd::kCarrierTrack && !dut.fast_reacq, "pass complete in CARRIER_TRACK");
  run_strobed(bench, 200);
  CHECK_EQ(dut.state, apd::kDataValid, "back in DATA_VALID");

  // Verify failure falls back to the search
  events.pn_lock = false;
  run_strobed(bench, 200);
  CHECK(dut.state == apd::kPnVerify && dut.fast_reacq, "second fast pass");
  pulse(bench, &apd::SupervisorEvents::acq_verify_fail);
  CHECK(dut.state == apd::kPnSearch && !dut.fast_reacq, "verify failure falls back to PN_SEARCH");

  // Timeout of the fast verify
  events.pn_lock = true;
  pulse(bench, &apd::SupervisorEvents::acq_detect);
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  run_strobed(bench, 200);
  CHECK_EQ(dut.state, apd::kDataValid, "DATA_VALID again");
  events.pn_lock = false;
  run_strobed(bench, 200);
  CHECK(dut.state == apd::kPnVerify && dut.fast_reacq, "third fast pass");
  uint64_t cycles = 0;
  while (!dut.timeout && cycles < 3 * kUnit) {
    bench.step();
    ++cycles;
  }
  CHECK(dut.state == apd::kPnSearch && !dut.fast_reacq && cycles + 200 >= kUnit,
        "fast PN_VERIFY times out to PN_SEARCH after timeout_reacq (%llu cycles)",
        (unsigned long long)cycles);

  // Carrier dropout: fast sweep state, its timeout re-enters the sweep as a full one
  events.pn_lock = true;
  pulse(bench, &apd::SupervisorEvents::acq_detect);
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  run_strobed(bench, 200);
  CHECK_EQ(dut.state, apd::kDataValid, "DATA_VALID before the carrier dropout");
  events.carrier_lock = events.carrier_prelock = false;
  run_strobed(bench, 200);
  CHECK(dut.state == apd::kCarrierSweep && dut.fast_reacq, "carrier dropout starts a fast sweep state");
  cycles = 0;
  while (!dut.timeout && cycles < 3 * kUnit) {
    bench.inputs.hsym = bench.cycle() % 20 == 0;
    bench.step();
    ++cycles;
  }
  CHECK(dut.state == apd::kCarrierSweep && dut.entry && !dut.fast_reacq,
        "fast sweep timeout re-enters CARRIER_SWEEP as a full sweep");

  // Disabled: a PN dropout goes to the search
  bench.config.reacq_enable = false;
  events.carrier_lock = events.carrier_prelock = true;
  run_strobed(bench, 200);
  CHECK_EQ(dut.state, apd::kDataValid, "DATA_VALID with fast reacquisition disabled");
  events.pn_lock = false;
  run_strobed(bench, 200);
  CHECK(dut.state == apd::kPnSearch && !dut.fast_reacq, "disabled: PN dropout goes to PN_SEARCH");
  CHECK_EQ(bench.mismatches, 0u, "model mismatches");
}

// Lock hold: set from the first strobe with every watched lock, cleared by a missed evaluation,
// by a missed hold-in dwell for a whole hold-off, and outside the tracking states. A store older
// than timeout_reacq starts no fast pass.
void test_locks_held(Bench& bench) {
  auto& dut = bench.dut();
  auto& events = bench.inputs.events;
  constexpr uint64_t kHoldoff = kUnit << 10;
  bench.config.eval_len = 4;
  bench.config.dropout_count = 2;
  bench.config.reacq_enable = true;
  bench.config.timeout_reacq = 1;
  bench.inputs.enable = true;
  healthy(bench.inputs);
  bench.run(3);
  CHECK(dut.state == apd::kPnSearch && !dut.locks_held, "clear in PN_SEARCH");
  pulse(bench, &apd::SupervisorEvents::acq_detect);
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  CHECK(dut.state == apd::kCodePullin && !dut.locks_held, "clear on entry to CODE_PULLIN");
  events.code_settled = events.timing_settled = false;
  bench.run(5);
  CHECK(!dut.locks_held, "clear until the first strobe");
  bench.inputs.hsym = true;
  bench.step();
  bench.inputs.hsym = false;
  bench.step();
  CHECK(dut.locks_held, "set at the first strobe with PN lock in CODE_PULLIN");

  // Missed hold-in dwell, hold-off to its last cycle, then set at the next strobe
  pulse(bench, &apd::SupervisorEvents::pn_miss);
  CHECK(!dut.locks_held, "cleared by a missed hold-in dwell");
  bool early = false;
  for (uint64_t index = 1; index < kHoldoff; ++index) {
    bench.inputs.hsym = index % 20 == 0;
    bench.step();
    early |= dut.locks_held;
  }
  bench.inputs.hsym = false;
  CHECK(!early, "held clear through the hold-off of %llu cycles", (unsigned long long)kHoldoff);
  bench.step();
  bench.inputs.hsym = true;
  bench.step();
  bench.inputs.hsym = false;
  bench.step();
  CHECK(dut.locks_held && dut.state == apd::kCodePullin, "set at the first strobe after the hold-off");

  // Carrier lock missing at one strobe in CARRIER_TRACK
  events.code_settled = events.timing_settled = true;
  events.symbol_lock = false;
  run_strobed(bench, 60);
  CHECK_EQ(dut.state, apd::kSymbolSync, "SYMBOL_SYNC without symbol lock");
  CHECK(dut.locks_held, "held in SYMBOL_SYNC, symbol lock not watched");
  events.carrier_lock = false;
  bench.inputs.hsym = true;
  bench.step();
  bench.inputs.hsym = false;
  events.carrier_lock = true;
  bench.step();
  CHECK(!dut.locks_held, "cleared by a missed carrier lock evaluation in SYMBOL_SYNC");
  run_strobed(bench, 30);
  CHECK(dut.locks_held, "set again at the next strobe with carrier lock");
  events.symbol_lock = true;
  run_strobed(bench, 60);
  CHECK(dut.state == apd::kDataValid && dut.locks_held, "held in DATA_VALID");
  events.symbol_lock = false;
  bench.inputs.hsym = true;
  bench.step();
  bench.inputs.hsym = false;
  bench.step();
  CHECK(!dut.locks_held, "cleared by a missed symbol lock evaluation in DATA_VALID");
  events.symbol_lock = true;
  run_strobed(bench, 30);

  // A miss in DATA_VALID stops the store, so a dropout after more than timeout_reacq goes to
  // the search, while a dropout within it starts a fast pass
  pulse(bench, &apd::SupervisorEvents::pn_miss);
  run_strobed(bench, kUnit + 100);
  CHECK(dut.state == apd::kDataValid && !dut.locks_held, "DATA_VALID with the store stopped");
  events.pn_lock = false;
  run_strobed(bench, 400);
  CHECK(dut.state == apd::kPnSearch && !dut.fast_reacq,
        "dropout with a store older than timeout_reacq goes to PN_SEARCH (state %s)",
        apd::state_name(dut.state));
  events.pn_lock = true;
  pulse(bench, &apd::SupervisorEvents::acq_detect);
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  run_strobed(bench, 300);
  CHECK(dut.state == apd::kDataValid && dut.locks_held, "DATA_VALID again");
  pulse(bench, &apd::SupervisorEvents::pn_miss);
  run_strobed(bench, kUnit - 1000);
  events.pn_lock = false;
  run_strobed(bench, 400);
  CHECK(dut.state == apd::kPnVerify && dut.fast_reacq && !dut.locks_held,
        "dropout within timeout_reacq of the store starts a fast pass (state %s)",
        apd::state_name(dut.state));
  CHECK_EQ(bench.mismatches, 0u, "model mismatches");
}

// Steps until the timeout pulse and returns the cycles taken, or the limit
uint64_t wait_for_timeout(Bench& bench, uint64_t limit, bool strobes) {
  uint64_t cycles = 0;
  do {
    if (strobes) bench.inputs.hsym = bench.cycle() % 20 == 0;
    bench.step();
    ++cycles;
  } while (!bench.dut().timeout && cycles < limit);
  bench.inputs.hsym = false;
  return cycles;
}

// Takes a healthy chain from IDLE through CARRIER_SWEEP into CARRIER_VERIFY, with carrier lock clear
void reach_carrier_verify(Bench& bench) {
  auto& events = bench.inputs.events;
  bench.inputs.enable = true;
  healthy(bench.inputs);
  events.carrier_prelock = events.carrier_lock = events.carrier_settled = false;
  CHECK(bench.run_until_state(apd::kPnSearch, 10), "settled front end opens the search");
  pulse(bench, &apd::SupervisorEvents::acq_detect);
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  CHECK(bench.run_until_state(apd::kCarrierSweep, 10), "settled code loop opens the sweep");
  events.carrier_prelock = true;
  CHECK(bench.run_until_state(apd::kCarrierVerify, 10), "preliminary lock enters CARRIER_VERIFY");
}

// CARRIER_VERIFY times out back into the sweep while PN lock holds, and into the search once PN
// lock is clear. No strobe comes while a lock is clear, so no dropout can pre-empt the timeout.
void test_timeout_carrier_verify(Bench& bench) {
  auto& dut = bench.dut();
  auto& events = bench.inputs.events;
  bench.config.timeout_cverify = 2;
  bench.config.eval_len = 4;
  bench.config.dropout_count = 2;

  // PN lock held
  reach_carrier_verify(bench);
  CHECK(dut.entry, "CARRIER_VERIFY entered with entry");
  uint64_t cycles = wait_for_timeout(bench, 4 * kUnit, true);
  CHECK(cycles == 2 * kUnit, "CARRIER_VERIFY timeout after %llu cycles, expected %llu",
        (unsigned long long)cycles, (unsigned long long)(2 * kUnit));
  CHECK(dut.state == apd::kCarrierSweep && dut.entry && !dut.dropout,
        "timeout with PN lock enters CARRIER_SWEEP with entry (state %s)", apd::state_name(dut.state));

  // Carrier recovery drops a stale preliminary lock one edge after it sees the sweep
  events.carrier_prelock = false;
  bench.run(100);
  CHECK_EQ(dut.state, apd::kCarrierSweep, "sweep holds without preliminary lock");

  // PN lock clear at the timeout
  events.carrier_prelock = true;
  CHECK(bench.run_until_state(apd::kCarrierVerify, 10), "preliminary lock enters CARRIER_VERIFY again");
  bench.run(1000);
  events.pn_lock = false;
  cycles = 1000 + wait_for_timeout(bench, 4 * kUnit, false);
  CHECK(cycles == 2 * kUnit, "second CARRIER_VERIFY timeout after %llu cycles", (unsigned long long)cycles);
  CHECK(dut.state == apd::kPnSearch && dut.entry && !dut.dropout,
        "timeout without PN lock enters PN_SEARCH (state %s)", apd::state_name(dut.state));

  // A fast pass that times out in CARRIER_VERIFY ends the pass and opens a full sweep
  bench.config.reacq_enable = true;
  bench.config.timeout_reacq = 8;
  events.pn_lock = true;
  events.carrier_prelock = events.carrier_lock = events.carrier_settled = false;
  pulse(bench, &apd::SupervisorEvents::acq_detect);
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  CHECK(bench.run_until_state(apd::kCarrierSweep, 10), "sweep before the fast pass");
  events.carrier_prelock = events.carrier_lock = events.carrier_settled = true;
  run_strobed(bench, 400);
  CHECK_EQ(dut.state, apd::kDataValid, "DATA_VALID before the carrier dropout");
  events.carrier_prelock = events.carrier_lock = false;
  run_strobed(bench, 400);
  CHECK(dut.state == apd::kCarrierSweep && dut.fast_reacq, "carrier dropout starts a fast sweep state");
  events.carrier_prelock = true;
  CHECK(bench.run_until_state(apd::kCarrierVerify, 10) && dut.fast_reacq, "fast CARRIER_VERIFY");
  cycles = wait_for_timeout(bench, 4 * kUnit, false);
  CHECK(cycles == 2 * kUnit, "fast CARRIER_VERIFY times out after its own field (%llu cycles)",
        (unsigned long long)cycles);
  CHECK(dut.state == apd::kCarrierSweep && dut.entry && !dut.fast_reacq,
        "fast CARRIER_VERIFY timeout enters a full CARRIER_SWEEP (state %s, fast %d)",
        apd::state_name(dut.state), dut.fast_reacq);
  CHECK_EQ(bench.mismatches, 0u, "model mismatches");
}

// CARRIER_TRACK without carrier_settled: with both locks the timeout re-enters the state, without
// carrier lock it returns to the sweep, and without PN lock to the search
void test_timeout_carrier_track(Bench& bench) {
  auto& dut = bench.dut();
  auto& events = bench.inputs.events;
  bench.config.timeout_ctrack = 1;
  bench.config.eval_len = 4;
  bench.config.dropout_count = 2;

  reach_carrier_verify(bench);
  events.carrier_lock = true;
  CHECK(bench.run_until_state(apd::kCarrierTrack, 10) && dut.entry, "carrier lock enters CARRIER_TRACK");

  // Both locks held, strobes running: two re-entries, each a full timeout from its own entry
  for (int round = 0; round < 2; ++round) {
    const uint64_t cycles = wait_for_timeout(bench, 3 * kUnit, true);
    CHECK(cycles == kUnit, "CARRIER_TRACK timeout %d after %llu cycles", round, (unsigned long long)cycles);
    CHECK(dut.state == apd::kCarrierTrack && dut.entry && !dut.dttl_restart,
          "timeout %d with both locks re-enters CARRIER_TRACK with entry (state %s)", round,
          apd::state_name(dut.state));
  }

  // Carrier lock clear
  bench.run(500);
  events.carrier_lock = false;
  uint64_t cycles = 500 + wait_for_timeout(bench, 3 * kUnit, false);
  CHECK(cycles == kUnit, "CARRIER_TRACK timeout without carrier lock after %llu cycles",
        (unsigned long long)cycles);
  CHECK(dut.state == apd::kCarrierSweep && dut.entry && !dut.dropout,
        "timeout without carrier lock enters CARRIER_SWEEP (state %s)", apd::state_name(dut.state));

  // PN lock clear, carrier lock held: PN comes first
  events.carrier_prelock = false;
  bench.run(10);
  events.carrier_prelock = events.carrier_lock = true;
  CHECK(bench.run_until_state(apd::kCarrierTrack, 10), "CARRIER_TRACK again");
  events.pn_lock = false;
  cycles = wait_for_timeout(bench, 3 * kUnit, false);
  CHECK(dut.state == apd::kPnSearch && dut.entry && !dut.dropout && cycles == kUnit,
        "timeout without PN lock enters PN_SEARCH after %llu cycles (state %s)", (unsigned long long)cycles,
        apd::state_name(dut.state));
  CHECK_EQ(bench.mismatches, 0u, "model mismatches");
}

// The largest dropout_count: with eval_len 1 a lock clear from the first strobe on is lost at
// exactly strobe 255, in CODE_PULLIN (PN), CARRIER_TRACK (carrier) and DATA_VALID (symbol)
void test_dropout_count_max(Bench& bench) {
  auto& dut = bench.dut();
  auto& events = bench.inputs.events;
  bench.config.eval_len = 1;
  bench.config.dropout_count = 255;

  // Strobes every 20 cycles in the watching state until the dropout pulse
  // The entry cycle has no strobe, since PN lock is watched only from the cycle after it
  auto count_strobes = [&](int watching) {
    bench.step();
    int strobes = 0;
    for (int cycles = 0; cycles < 20 * 400 && dut.state == watching; ++cycles) {
      bench.inputs.hsym = bench.cycle() % 20 == 0;
      if (bench.inputs.hsym) ++strobes;
      bench.step();
    }
    bench.inputs.hsym = false;
    return strobes;
  };

  // PN lock in CODE_PULLIN
  bench.inputs.enable = true;
  healthy(bench.inputs);
  events.code_settled = false;
  CHECK(bench.run_until_state(apd::kPnSearch, 10), "search");
  pulse(bench, &apd::SupervisorEvents::acq_detect);
  events.pn_lock = false;
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  CHECK_EQ(dut.state, apd::kCodePullin, "CODE_PULLIN");
  int strobes = count_strobes(apd::kCodePullin);
  CHECK(strobes == 255 && dut.state == apd::kPnSearch && dut.dropout,
        "PN dropout at strobe %d (expected 255), state %s", strobes, apd::state_name(dut.state));

  // Carrier lock in CARRIER_TRACK
  events.pn_lock = events.code_settled = true;
  events.carrier_settled = false;
  pulse(bench, &apd::SupervisorEvents::acq_detect);
  pulse(bench, &apd::SupervisorEvents::acq_verified);
  CHECK(bench.run_until_state(apd::kCarrierTrack, 10), "CARRIER_TRACK");
  events.carrier_lock = false;
  strobes = count_strobes(apd::kCarrierTrack);
  CHECK(strobes == 255 && dut.state == apd::kCarrierSweep && dut.dropout,
        "carrier dropout at strobe %d (expected 255), state %s", strobes, apd::state_name(dut.state));

  // Symbol lock in DATA_VALID
  events.carrier_prelock = false;
  bench.run(2);
  events.carrier_prelock = events.carrier_lock = events.carrier_settled = true;
  CHECK(bench.run_until_state(apd::kDataValid, 10), "DATA_VALID");
  events.symbol_lock = false;
  strobes = count_strobes(apd::kDataValid);
  CHECK(strobes == 255 && dut.state == apd::kSymbolSync && dut.dropout,
        "symbol dropout at strobe %d (expected 255), state %s", strobes, apd::state_name(dut.state));
  CHECK_EQ(bench.mismatches, 0u, "model mismatches");
}

// Random link behaviour in regimes, compared with the model every cycle
void test_random(Bench& bench, apd::Rng& rng, uint64_t cycles) {
  auto& config = bench.config;
  auto pick_timeout = [&]() { return rng.chance(0.2) ? 0u : static_cast<uint32_t>(1 + rng.below(3)); };
  config.timeout_agc = pick_timeout();
  config.timeout_pullin = pick_timeout();
  config.timeout_sweep = pick_timeout();
  config.timeout_cverify = pick_timeout();
  config.timeout_ctrack = pick_timeout();
  config.timeout_symsync = pick_timeout();
  config.eval_len = static_cast<uint32_t>(rng.below(7));
  config.dropout_count = static_cast<uint32_t>(rng.below(5));
  config.reacq_enable = rng.chance(0.8);
  config.reacq_window = static_cast<uint32_t>(rng.below(256));
  config.timeout_reacq = static_cast<uint32_t>(1 + rng.below(2));
  std::printf("timeouts %u %u %u %u %u %u, eval_len %u, dropout_count %u, reacq %d/%u\n",
              config.timeout_agc, config.timeout_pullin, config.timeout_sweep, config.timeout_cverify,
              config.timeout_ctrack, config.timeout_symsync, config.eval_len, config.dropout_count,
              config.reacq_enable, config.timeout_reacq);

  // Each lock level is held high, held low or flickers for the length of a regime
  struct Level {
    bool apd::SupervisorEvents::*field;
    int mode = 0;
  };
  Level levels[] = {{&apd::SupervisorEvents::agc_settled},     {&apd::SupervisorEvents::pn_lock},
                    {&apd::SupervisorEvents::code_settled},    {&apd::SupervisorEvents::timing_settled},
                    {&apd::SupervisorEvents::timing_no_transition},
                    {&apd::SupervisorEvents::carrier_prelock}, {&apd::SupervisorEvents::carrier_lock},
                    {&apd::SupervisorEvents::carrier_settled}, {&apd::SupervisorEvents::symbol_lock},
                    {&apd::SupervisorEvents::ambiguity_resolved}};

  uint64_t visits[10] = {};
  uint64_t timeouts[10] = {};
  uint64_t reentries = 0;
  uint64_t dropouts = 0;
  uint64_t restarts = 0;
  uint64_t fast_starts = 0;
  uint64_t fast_completed = 0;
  uint64_t regime_end = 0;
  uint64_t strobe_next = 0;
  int disable_left = 0;
  auto& dut = bench.dut();
  auto& events = bench.inputs.events;

  for (uint64_t index = 0; index < cycles; ++index) {
    if (bench.cycle() >= regime_end) {
      regime_end = bench.cycle() + 500 + rng.below(rng.chance(0.5) ? 4000 : 200000);
      for (auto& level : levels) {
        const double draw = rng.uniform();
        level.mode = draw < 0.75 ? 1 : (draw < 0.9 ? 0 : 2);
      }
      bench.inputs.doppler = static_cast<uint32_t>(rng.next());
    }
    for (auto& level : levels) {
      if (level.mode == 2) {
        if (rng.chance(0.02)) events.*level.field = !(events.*level.field);
      } else {
        events.*level.field = level.mode == 1;
      }
    }
    events.acq_detect = rng.chance(1.0 / 2000);
    events.acq_verified = rng.chance(1.0 / 3000);
    events.acq_verify_fail = rng.chance(1.0 / 6000);
    events.acq_search_wrap = rng.chance(1.0 / 5000);
    events.pn_miss = rng.chance(1.0 / 50000);
    bench.inputs.hsym = bench.cycle() >= strobe_next;
    if (bench.inputs.hsym) strobe_next = bench.cycle() + 8 + rng.below(24);
    if (disable_left > 0) {
      --disable_left;
    } else if (rng.chance(2e-6)) {
      disable_left = static_cast<int>(1 + rng.below(40));
    }
    bench.inputs.enable = disable_left == 0;

    const int before = dut.state;
    const bool fast_before = dut.fast_reacq;
    bench.step();
    if (dut.entry) ++visits[dut.state];
    if (dut.timeout) ++timeouts[before];
    if (dut.timeout && dut.state == before && dut.entry) ++reentries;
    if (dut.dropout) ++dropouts;
    if (dut.dttl_restart) ++restarts;
    if (dut.fast_reacq && !fast_before) ++fast_starts;
    if (fast_before && dut.state == apd::kCarrierTrack) ++fast_completed;
  }

  std::printf("entries:");
  for (int state = 0; state <= apd::kDataValid; ++state)
    std::printf(" %s %llu", apd::state_name(state), (unsigned long long)visits[state]);
  std::printf("\ntimeouts:");
  for (int state = 0; state <= apd::kDataValid; ++state)
    std::printf(" %s %llu", apd::state_name(state), (unsigned long long)timeouts[state]);
  std::printf("\nre-entries %llu, dropouts %llu, DTTL restarts %llu, fast passes %llu, completed %llu\n",
              (unsigned long long)reentries, (unsigned long long)dropouts, (unsigned long long)restarts,
              (unsigned long long)fast_starts, (unsigned long long)fast_completed);

  CHECK_EQ(bench.mismatches, 0u, "cycles that differ from the model");
  CHECK(visits[apd::kDataValid] > 0, "DATA_VALID reached");
  CHECK(dropouts > 0, "dropouts seen");
  uint64_t all_timeouts = 0;
  for (uint64_t count : timeouts) all_timeouts += count;
  CHECK(all_timeouts > 0, "timeouts seen");
  if (config.reacq_enable) CHECK(fast_completed > 0, "fast passes completed");
}

// Double-precision telemetry against the block, over metrics, rates and Doppler words
void test_telemetry(Bench& bench, apd::Rng& rng) {
  auto& dut = bench.dut();
  double worst_esn0 = 0.0;
  double worst_cn0 = 0.0;
  double worst_doppler = 0.0;
  uint64_t latency = 0;
  int32_t previous = 0;
  double corrections[64];
  for (int index = 0; index < 64; ++index) corrections[index] = apd::esn0_entry_correction_db(index);
  std::printf("correction %.3f dB at the lowest entry, %.3f dB at the highest\n", corrections[0],
              corrections[63]);

  // Reset values, then the first estimate
  CHECK(dut.telemetry_cn0 == 0x8000 && dut.telemetry_esn0 == 0x8000 && !dut.telemetry_valid &&
            dut.telemetry_doppler == 0,
        "telemetry reset values");
  dut.lock_metric = 1000;
  dut.hsym_rate = 89060442;
  dut.carrier_lock = 1;
  bench.inputs.doppler = 5000;
  uint64_t first = 0;
  while (!dut.telemetry_valid && first < 1000) {
    bench.step();
    ++first;
  }
  CHECK_EQ(first, 66u, "first estimate after reset");

  const int rounds = 400;
  for (int round = 0; round < rounds; ++round) {
    int metric;
    if (round < 8) {
      const int edges[] = {1, 2, 32767, 32766, 16384, 0, -5, -32768};
      metric = edges[round];
    } else {
      metric = static_cast<int>(rng.below(32767)) + 1;
    }
    uint32_t rate = round % 5 == 0 ? static_cast<uint32_t>(rng.next()) | 1u
                                   : static_cast<uint32_t>(89060442.0 * std::exp2(rng.uniform() * 4 - 3));
    if (round == 8) rate = 0;
    int32_t doppler = round < 12 ? (round % 2 ? INT32_MAX : INT32_MIN)
                                 : static_cast<int32_t>(rng.below(2000000)) - 1000000;
    if (doppler == previous) doppler ^= 64;
    previous = doppler;
    const bool lock = rng.chance(0.8);
    dut.lock_metric = static_cast<uint16_t>(metric);
    dut.hsym_rate = rate;
    bench.inputs.doppler = static_cast<uint32_t>(doppler);
    dut.carrier_lock = lock;

    // The Doppler output moves once an estimate has sampled these inputs
    const uint32_t before = dut.telemetry_doppler;
    uint64_t waited = 0;
    do {
      bench.step();
      ++waited;
    } while (dut.telemetry_doppler == before && waited < 1000);
    latency = std::max(latency, waited);

    const bool usable = metric > 0 && rate != 0;
    CHECK(dut.telemetry_valid == (usable && lock), "round %d: valid %d (metric %d, rate %u, lock %d)",
          round, dut.telemetry_valid, metric, rate, lock);
    const double doppler_hz = doppler * (1e9 / 3.0) / 4294967296.0;
    const double doppler_error = std::fabs(static_cast<int32_t>(dut.telemetry_doppler) / 16.0 -
                                           std::clamp(doppler_hz, -134217728.0, 134217727.9375));
    worst_doppler = std::max(worst_doppler, doppler_error);
    if (!usable) {
      CHECK(dut.telemetry_cn0 == 0x8000 && dut.telemetry_esn0 == 0x8000,
            "round %d: no estimate reads 0x8000", round);
      continue;
    }
    const double m = metric / 32768.0;
    const double raw = 10.0 * std::log10(2.0 * m / (1.0 - m));
    const double symbol_rate = rate * (1e9 / 3.0 / 16.0) / 8589934592.0;
    const auto entries = apd::esn0_entries(raw);
    double esn0_error = 1e9, cn0_error = 1e9;
    for (const int entry : {entries.first, entries.second}) {
      const double esn0 = raw + corrections[entry];
      const double cn0 = esn0 + 10.0 * std::log10(symbol_rate);
      esn0_error = std::min(esn0_error,
                            std::fabs(static_cast<int16_t>(dut.telemetry_esn0) / 256.0 - esn0));
      cn0_error = std::min(cn0_error, std::fabs(static_cast<int16_t>(dut.telemetry_cn0) / 256.0 - cn0));
    }
    worst_esn0 = std::max(worst_esn0, esn0_error);
    worst_cn0 = std::max(worst_cn0, cn0_error);
  }
  std::printf("worst error: Es/N0 %.4f dB, C/N0 %.4f dB, Doppler %.4f Hz, latency %llu cycles\n",
              worst_esn0, worst_cn0, worst_doppler, (unsigned long long)latency);
  CHECK(latency <= 132, "estimate within 132 cycles of an input change (%llu)",
        (unsigned long long)latency);
  CHECK(worst_esn0 <= 0.02, "Es/N0 within 0.02 dB (worst %.4f)", worst_esn0);
  CHECK(worst_cn0 <= 0.02, "C/N0 within 0.02 dB (worst %.4f)", worst_cn0);
  CHECK(worst_doppler <= 0.07, "Doppler within 0.07 Hz (worst %.4f)", worst_doppler);

  // One estimate per period, measured with a Doppler input that changes every cycle
  dut.lock_metric = 1000;
  dut.hsym_rate = 89060442;
  uint64_t last_update = 0;
  uint64_t period = 0;
  int updates = 0;
  for (int index = 0; index < 1000; ++index) {
    bench.inputs.doppler = static_cast<uint32_t>(index * 1000);
    const uint32_t before = dut.telemetry_doppler;
    bench.step();
    if (dut.telemetry_doppler != before) {
      if (updates > 0) period = bench.cycle() - last_update;
      last_update = bench.cycle();
      ++updates;
    }
  }
  std::printf("estimate period %llu cycles\n", (unsigned long long)period);
  CHECK_EQ(period, 66u, "estimate period");

  // Code phase follows every replica sample outside a slew
  dut.replica_valid = 1;
  dut.replica_slewing = 0;
  dut.replica_phase = 1234;
  bench.step();
  dut.replica_valid = 0;
  dut.replica_phase = 77;
  bench.step();
  CHECK_EQ(dut.telemetry_code_phase, 1234u, "code phase from the last replica sample");
  dut.replica_valid = 1;
  dut.replica_slewing = 1;
  bench.step();
  CHECK_EQ(dut.telemetry_code_phase, 1234u, "code phase ignores a slewing sample");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  apd::Plusargs args(argc, argv);
  const std::string test = args.text("test", "timeout_reentry");
  const uint64_t seed = static_cast<uint64_t>(args.integer("seed", 1));
  const uint64_t cycles = static_cast<uint64_t>(args.integer("cycles", 4000000));
  apd::Rng rng(seed, "supervisor");

  Bench bench(cycles + 20'000'000);
  std::printf("supervisor: test %s, seed %llu\n", test.c_str(), (unsigned long long)seed);

  if (test == "timeout_reentry") test_timeout_reentry(bench);
  else if (test == "fast_reacq") test_fast_reacq(bench);
  else if (test == "locks_held") test_locks_held(bench);
  else if (test == "timeout_carrier_verify") test_timeout_carrier_verify(bench);
  else if (test == "timeout_carrier_track") test_timeout_carrier_track(bench);
  else if (test == "dropout_count_max") test_dropout_count_max(bench);
  else if (test == "random") test_random(bench, rng, cycles);
  else if (test == "telemetry") test_telemetry(bench, rng);
  else apd::Report::get().fail("unknown test %s", test.c_str());

  std::printf("cycles: %llu\n", (unsigned long long)bench.cycle());
  bench.dut().final();
  return apd::Report::get().finish();
}
