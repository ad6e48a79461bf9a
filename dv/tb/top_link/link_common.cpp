#include "link_common.h"

#include <cstdio>

#include "profiles.h"

namespace apd {

namespace {

const Plusargs* link_args = nullptr;

}  // namespace

void set_link_args(const Plusargs* args) { link_args = args; }

double link_number(const char* key, double fallback) {
  return link_args ? link_args->number(key, fallback) : fallback;
}

std::string link_text(const char* key, const std::string& fallback) {
  return link_args ? link_args->text(key, fallback) : fallback;
}

bool load_link_setup(const Plusargs& args, const std::string& cases, uint64_t seed,
                     TestSetup& setup, std::string& error) {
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

  setup.max_cycles = static_cast<uint64_t>(args.number("max_cycles", 40e6));
  setup.symbols = static_cast<size_t>(args.integer("symbols", 1000));
  setup.ready_probability = args.number("ready", 0.5);
  setup.verbose = args.has("verbose");
  setup.max_symbol_errors = args.integer("max_errors", -1);
  setup.if_offset = args.number("if_offset", 0.0);
  setup.measure_cn0 = args.number("measure_cn0", 0.0);
  if (args.has("track_registers")) {
    setup.track_registers.load(cases + "/" + args.text("track_registers") + ".txt");
    if (!setup.track_registers.ok()) {
      error = "register case file " + setup.track_registers.path() + " not found";
      return false;
    }
  }
  return true;
}

unsigned Link::poll() {
  const uint64_t cycle = bench_.cycle();
  const unsigned now = APD_GET(bench_.read(APD_RX_STATE), APD_RX_STATE_STATE);
  if (now != state_) {
    std::printf("cycle %10llu (%8.3f ms): %s\n", static_cast<unsigned long long>(cycle),
                milliseconds(cycle), state_name(now));
    std::fflush(stdout);
    changes_.push_back({cycle, now});
    state_ = now;
  }
  return now;
}

int64_t sign_extend(uint64_t value, unsigned bits) {
  const uint64_t sign = 1ull << (bits - 1);
  value &= (sign << 1) - 1;
  return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}

bool Link::visited(unsigned state, size_t from) const {
  for (size_t index = from; index < changes_.size(); ++index) {
    if (changes_[index].state == state) return true;
  }
  return false;
}

bool Link::run_until(unsigned target, uint64_t budget, uint64_t interval) {
  const uint64_t start = bench_.cycle();
  while (bench_.cycle() - start < budget) {
    if (poll() == target) return true;
    bench_.run(interval);
  }
  return poll() == target;
}

bool Link::hold(uint64_t cycles, unsigned low, unsigned high, uint64_t interval) {
  const uint64_t stop = bench_.cycle() + cycles;
  while (bench_.cycle() < stop) {
    const unsigned now = poll();
    if (now < low || now > high) return false;
    bench_.run(interval);
  }
  return true;
}

bool Link::bring_up(uint64_t budget) {
  bench_.hardware_reset(20);
  bench_.run(8);
  if (!chain_.program()) return false;
  chain_.clear_causes();
  chain_.enable(true);
  const bool reached = run_until(APD_STATE_DATA_VALID, budget);
  CHECK(reached, "DATA_VALID not reached within %.1f ms (state %s)", milliseconds(budget),
        state_name(state_));
  if (reached) {
    Report::get().note("DATA_VALID reached after %.3f ms", now_ms());
  } else {
    chain_.print_status();
  }
  return reached;
}

void Link::write_field(uint32_t address, uint32_t mask, uint32_t value) {
  const uint32_t word = bench_.read(address);
  bench_.write(address, field_put(word, mask, value));
}

Probe Link::probe() {
  Probe sample;
  bench_.write(APD_CTRL, chain_.control() | APD_CTRL_SNAPSHOT_MASK);
  sample.cycle = bench_.cycle();
  sample.state = poll();
  sample.events = bench_.read(APD_RX_EVENTS);
  sample.doppler = static_cast<int32_t>(bench_.read(APD_CR_DOPPLER));
  const uint64_t rate_low = bench_.read(APD_CG_RATE_LO);
  const uint64_t rate_high = APD_GET(bench_.read(APD_CG_RATE_HI), APD_CG_RATE_HI_VALUE);
  sample.rate = sign_extend(rate_low | rate_high << 32, 36);
  const uint64_t integrator_low = bench_.read(APD_DLL_INTEGRATOR_LO);
  const uint64_t integrator_high =
      APD_GET(bench_.read(APD_DLL_INTEGRATOR_HI), APD_DLL_INTEGRATOR_HI_VALUE);
  sample.integrator = sign_extend(integrator_low | integrator_high << 32, 36);
  return sample;
}

bool Link::apply() {
  bench_.write(APD_APPLY, APD_APPLY_GO_MASK);
  return (bench_.read(APD_IRQ_STATUS) & APD_IRQ_APPLY_ERROR) == 0;
}

}  // namespace apd
