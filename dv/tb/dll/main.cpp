#include <cmath>
#include <cstdio>
#include <sstream>
#include <vector>

#include "Vapd_tb_dll.h"
#include "bench.h"
#include "codegen_model.h"
#include "dll_model.h"
#include "fixed_point.h"
#include "random_source.h"

using namespace apd;

namespace {

constexpr int kIdle = 0;
constexpr double kBasebandRate = 1e9 / 48.0;
constexpr double kTwoTo48 = 281474976710656.0;

struct StateStep {
  uint64_t cycle;
  int state;
  bool fast;
};

// "state@cycle" pairs, for example "3@0 4@2000 7@60000"; "3f@90000" marks a fast pass
std::vector<StateStep> parse_schedule(const std::string &text) {
  std::vector<StateStep> steps;
  std::istringstream fields(text);
  std::string item;
  while (fields >> item) {
    const auto at = item.find('@');
    if (at == std::string::npos) continue;
    const std::string state = item.substr(0, at);
    const bool fast = !state.empty() && state.back() == 'f';
    steps.push_back({std::stoull(item.substr(at + 1)), std::stoi(state), fast});
  }
  return steps;
}

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  CaseFile cases = load_case(context);

  // CASE SETTINGS
  DllConfig config;
  config.pull_kp_shift = static_cast<uint32_t>(cases.unsigned_integer("pull_kp_shift", 29));
  config.pull_ki_shift = static_cast<uint32_t>(cases.unsigned_integer("pull_ki_shift", 15));
  config.track_kp_shift = static_cast<uint32_t>(cases.unsigned_integer("track_kp_shift", 26));
  config.track_ki_shift = static_cast<uint32_t>(cases.unsigned_integer("track_ki_shift", 8));
  config.pull_wide = static_cast<uint32_t>(cases.unsigned_integer("pull_wide", 3));
  config.settle_len = static_cast<uint32_t>(cases.unsigned_integer("settle_len", 64));
  config.settle_thresh = static_cast<uint32_t>(cases.unsigned_integer("settle_thresh", 4096));
  config.aid_ratio = static_cast<uint32_t>(cases.unsigned_integer("aid_ratio", 787411));
  config.corr_shift = static_cast<uint32_t>(cases.unsigned_integer("corr_shift", 0));

  CodegenConfig code;
  const double chips_per_second = cases.real("chips_per_second", 3.08e6);
  code.chip_rate = static_cast<uint64_t>(std::llround(2.0 * chips_per_second / kBasebandRate * kTwoTo48));
  code.lfsr1_taps = 0x204;
  code.lfsr1_init = 0x3ff;
  code.lfsr1_len = 9;
  code.lfsr2_taps = 0x3a6;
  code.lfsr2_init = 0x3ff;
  code.lfsr2_len = 9;
  code.gold = true;
  code.period = 1023;

  const uint64_t seed = cases.unsigned_integer("seed", 1);
  const uint64_t cycles = cases.unsigned_integer("cycles", 400000);
  const double amplitude = cases.real("amplitude", 100.0);
  const double noise_sigma = cases.real("noise_sigma", 100.0);
  const double frequency = cases.real("frequency", 0.0);
  const double code_doppler = cases.real("code_doppler", 0.0);  // chip/s on the received code
  const int64_t code_delay = cases.integer("code_delay", 0);
  const double samples_per_half_symbol = cases.real("samples_per_half_symbol", 48.225);
  const double doppler_rate = cases.real("doppler_rate", 0.0);  // Doppler word LSB per cycle
  const int64_t doppler_start = cases.integer("doppler_start", 0);
  const uint64_t slews = cases.unsigned_integer("slews", 0);
  const uint64_t reset_at = cases.unsigned_integer("reset_at", 0);  // reset in mid-run, 0 for none
  const uint64_t reset_cycles = cases.unsigned_integer("reset_cycles", 5);
  const uint64_t wide_starts = cases.unsigned_integer("wide_starts", 0);  // whole wide starts the run must make
  const int64_t bin = cases.integer("bin", 0);  // code-rate bin, 2^-48 half-chip per sample
  // A fast pass hands over the coast rate plus this residual
  const int64_t handover_residual = cases.integer("handover_residual", 0);
  const std::vector<StateStep> schedule = parse_schedule(cases.text("states", "3@0 4@1000"));
  RandomSource random(seed);

  std::printf(
      "case %s seed %llu cycles %llu gains pull %u/%u wide %u track %u/%u corr_shift %u amplitude %.1f noise %.1f\n",
      cases.path().c_str(), (unsigned long long)seed, (unsigned long long)cycles, config.pull_kp_shift,
      config.pull_ki_shift, config.pull_wide, config.track_kp_shift, config.track_ki_shift, config.corr_shift,
      amplitude, noise_sigma);

  Bench<Vapd_tb_dll> bench(context, cycles + reset_cycles + 100);
  uint64_t reset_checks = 0;
  CodegenModel replica(code);
  DllModel model(config);
  Scoreboard board(std::atoi(plusarg(context, "report", "10").c_str()));

  bench->cfg_pull_kp_shift = config.pull_kp_shift;
  bench->cfg_pull_ki_shift = config.pull_ki_shift;
  bench->cfg_track_kp_shift = config.track_kp_shift;
  bench->cfg_track_ki_shift = config.track_ki_shift;
  bench->cfg_pull_wide = config.pull_wide;
  bench->cfg_settle_len = config.settle_len;
  bench->cfg_settle_thresh = config.settle_thresh;
  bench->cfg_aid_ratio = config.aid_ratio;
  bench->cfg_corr_shift = config.corr_shift;
  bench->ctrl_state = kIdle;
  bench.reset();

  // Received code position, with its own rate and a random starting phase
  const uint64_t signal_rate = static_cast<uint64_t>(
      std::llround(2.0 * (chips_per_second + code_doppler) / kBasebandRate * kTwoTo48));
  uint64_t signal_acc = random.next() & unsigned_max(48);
  int64_t signal_position = 2;
  double carrier_phase = 0.0;
  double half_symbol_phase = random.uniform();
  const uint32_t slot_phase = static_cast<uint32_t>(random.below(16));
  std::vector<uint64_t> slew_times;
  for (uint64_t n = 0; n < slews; ++n) slew_times.push_back(random.range(2000, cycles - 2000));

  int state = kIdle;
  bool fast = false;
  uint64_t coast_cycles = 0, handovers = 0, rate_checks = 0;
  bool bin_dropped = false;  // acquisition drives a zero bin from the handover to the next search
  bool handed_over = false;
  int64_t handover_rate = 0;
  int32_t doppler = static_cast<int32_t>(doppler_start);
  bool hsym_second = false;
  int64_t hsym_at = -1;
  CodegenInputs code_in;
  uint64_t loop_changes = 0, aid_nonzero = 0, settled_cycles = 0, strobes = 0;
  int64_t last_loop = 0;

  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    // RESET IN MID-RUN
    if (reset_at && cycle == reset_at) {
      bench->rst_n = 0;
      for (uint64_t n = 0; n < reset_cycles; ++n) {
        bench.tick();
        ++reset_checks;
        board.check(bench->rate_loop == 0 && bench->rate_aid == 0 && !bench->settled,
                    "reset cycle %llu: loop %lld aid %lld settled %d", (unsigned long long)n,
                    (long long)signed_bits_of(bench->rate_loop, 0, 36), (long long)signed_bits_of(bench->rate_aid, 0, 36),
                    bench->settled);
      }
      bench->rst_n = 1;
      model = DllModel(config);
      hsym_at = -1;
    }

    // SUPERVISOR AND DOPPLER
    for (const StateStep &step : schedule) {
      if (step.cycle == cycle) {
        state = step.state;
        fast = step.fast;
      }
    }
    if (state <= 2) bin_dropped = false;
    bench->ctrl_state = state;
    bench->ctrl_entry = 0;
    bench->ctrl_fast_reacq = fast;

    // HANDOVER
    // In the last cycle of PN_VERIFY the closed rate comes with the verify pass: the bin in a
    // full pass, the coast rate plus a residual in a fast pass.
    bool handover = false;
    for (const StateStep &step : schedule) {
      if (step.cycle == cycle + 1 && state == 3 && step.state == 4) handover = true;
    }
    bench->handover_valid = handover;
    if (handover) {
      handover_rate = fast ? replica.coast_rate() + handover_residual : bin;
      bench->handover_rate = static_cast<uint64_t>(handover_rate) & unsigned_max(36);
      ++handovers;
    }

    // BASEBAND INTO THE CODE GENERATOR
    code_in.idle = state == kIdle;
    code_in.search = state == 2;
    code_in.locks_held = state >= 4;
    code_in.valid = (cycle % 16) == slot_phase;
    code_in.loop = signed_bits_of(bench->rate_loop, 0, 36);
    code_in.aid = signed_bits_of(bench->rate_aid, 0, 36);
    code_in.bin = bin_dropped ? 0 : bin;
    code_in.coast = fast && state == 3;
    if (code_in.coast) ++coast_cycles;
    if (handed_over && code_in.valid) {
      // The first sample after the handover runs at exactly the handed-over rate
      const int64_t total = code_in.bin + code_in.loop + code_in.aid;
      ++rate_checks;
      board.check(total == handover_rate, "cycle %llu rate after the handover %lld, handed over %lld",
                  (unsigned long long)cycle, (long long)total, (long long)handover_rate);
      handed_over = false;
    }
    if (code_in.valid) {
      doppler = static_cast<int32_t>(doppler_start + std::llround(doppler_rate * static_cast<double>(cycle)));
      const uint64_t sum = signal_acc + signal_rate;
      if ((sum >> 48) & 1) ++signal_position;
      signal_acc = sum & unsigned_max(48);
      const double sign = replica.chip(signal_position - code_delay) ? -1.0 : 1.0;
      carrier_phase += 2.0 * M_PI * frequency / kBasebandRate;
      code_in.re = static_cast<int32_t>(saturate_signed(
          std::llround(amplitude * sign * std::cos(carrier_phase) + noise_sigma * random.gaussian()), 12));
      code_in.im = static_cast<int32_t>(saturate_signed(
          std::llround(amplitude * sign * std::sin(carrier_phase) + noise_sigma * random.gaussian()), 12));
    }
    if (!code_in.slew_valid && !slew_times.empty() && cycle >= slew_times.front() && !code_in.idle) {
      code_in.slew_valid = true;
      code_in.slew_advance = random.bit();
      code_in.slew_count = static_cast<uint32_t>(random.range(1, 6));
      slew_times.erase(slew_times.begin());
    }
    const bool accepted = code_in.slew_valid && !replica.busy() && !code_in.idle;
    bench->doppler = static_cast<uint32_t>(doppler);

    // REPLICA AND STROBE INTO THE LOOP
    const Replica &word = replica.replica();
    DllInputs in;
    in.state = state;
    in.valid = word.valid;
    in.slewing = word.slewing;
    in.re = word.re;
    in.im = word.im;
    in.early = word.early;
    in.late = word.late;
    in.doppler = doppler;
    in.handover = handover;
    in.handover_rate = handover_rate;
    if (word.valid) {
      half_symbol_phase += 1.0 / samples_per_half_symbol;
      if (half_symbol_phase >= 1.0) {
        half_symbol_phase -= 1.0;
        hsym_at = static_cast<int64_t>(cycle) + 4;
      }
    }
    in.hsym = static_cast<int64_t>(cycle) == hsym_at;
    if (in.hsym) {
      hsym_second = !hsym_second;
      ++strobes;
    }
    bench->rep_valid = word.valid;
    bench->rep_re = static_cast<uint16_t>(word.re) & 0xfff;
    bench->rep_im = static_cast<uint16_t>(word.im) & 0xfff;
    bench->rep_early = word.early;
    bench->rep_prompt = word.prompt;
    bench->rep_late = word.late;
    bench->rep_step = word.step;
    bench->rep_slewing = word.slewing;
    bench->rep_phase = word.phase;
    bench->hsym_valid = in.hsym;
    bench->hsym_second = hsym_second;

    bench.tick();
    replica.edge(code_in);
    model.edge(in);
    if (accepted) code_in.slew_valid = false;
    if (handover) {
      bin_dropped = true;
      handed_over = true;
    }

    // COMPARE
    const int64_t loop = signed_bits_of(bench->rate_loop, 0, 36);
    const int64_t aid = signed_bits_of(bench->rate_aid, 0, 36);
    board.check(loop == model.loop() && aid == model.aid(), "cycle %llu loop %lld aid %lld, expected %lld %lld",
                (unsigned long long)cycle, (long long)loop, (long long)aid, (long long)model.loop(),
                (long long)model.aid());
    board.check(bench->settled == model.settled(), "cycle %llu settled %d expected %d", (unsigned long long)cycle,
                bench->settled, model.settled());
    const int32_t discriminator = static_cast<int32_t>(signed_bits_of(bench->status_discriminator, 0, 16));
    const int64_t integrator = signed_bits_of(bench->status_integrator, 0, 36);
    board.check(discriminator == model.status_discriminator() && integrator == model.status_integrator(),
                "cycle %llu status D %d I %lld, expected %d %lld", (unsigned long long)cycle, discriminator,
                (long long)integrator, model.status_discriminator(), (long long)model.status_integrator());
    if (loop != last_loop) ++loop_changes;
    last_loop = loop;
    if (aid != 0) ++aid_nonzero;
    if (bench->settled) ++settled_cycles;
  }

  std::printf("compared %llu cycles of loop, aid, settled and status over %llu updates (%llu strobes, %llu pieces)\n",
              (unsigned long long)cycles, (unsigned long long)model.updates(), (unsigned long long)strobes,
              (unsigned long long)model.pieces());
  std::printf("loop output changed %llu times, aid nonzero in %llu cycles, settled in %llu cycles, final loop %lld "
              "aid %lld\n",
              (unsigned long long)loop_changes, (unsigned long long)aid_nonzero, (unsigned long long)settled_cycles,
              (long long)model.loop(), (long long)model.aid());
  std::printf("handovers %llu, coast cycles %llu, rate compared after %llu handovers\n",
              (unsigned long long)handovers, (unsigned long long)coast_cycles, (unsigned long long)rate_checks);
  if (rate_checks != handovers)
    finish_fail("%llu handovers, %llu rate checks", (unsigned long long)handovers, (unsigned long long)rate_checks);
  if (reset_at) std::printf("reset in mid-run at cycle %llu, %llu cycles checked in reset\n",
                          (unsigned long long)reset_at, (unsigned long long)reset_checks);
  std::printf("checks %llu, mismatches %llu\n", (unsigned long long)board.compared(),
              (unsigned long long)board.mismatches());
  if (board.mismatches()) finish_fail("%llu mismatches", (unsigned long long)board.mismatches());
  if (model.updates() == 0) finish_fail("no loop update happened");
  std::printf("updates %llu, of them in the wide start %llu (%llu per start)\n", (unsigned long long)model.updates(),
              (unsigned long long)model.wide_updates(), (unsigned long long)dll_wide_updates(config));
  if (model.wide_updates() < wide_starts * dll_wide_updates(config)) {
    finish_fail("fewer than %llu whole wide starts were run", (unsigned long long)wide_starts);
  }
  std::printf("PASS\n");
  return 0;
}
