#include <cmath>
#include <complex>
#include <cstdio>
#include <vector>

#include "Vapd_tb_frontend.h"
#include "bench.h"
#include "fixed_point.h"
#include "frontend_model.h"
#include "if_source.h"
#include "random_source.h"
#include "spectrum.h"

using namespace apd;

namespace {

constexpr int kIdle = 0;
constexpr int kAgcSettle = 1;
constexpr double kHzPerLsb = kSampleRate / 4294967296.0;

struct Run {
  uint64_t cycles = 0;
  uint64_t idle_cycles = 0;
  int state = kAgcSettle;
  bool vga_loop = false;  // scale the IF by the VGA word the design drives
  uint64_t frequency_writes = 0;
  uint64_t idle_pulses = 0;
  uint64_t agc_writes = 0;  // AGC fields written at random cycles
  bool spur_check = false;
  double spur_limit_dbc = -60.0;
  size_t fft_size = 4096;
  uint64_t reset_at = 0;  // reset asserted in mid-run at this cycle, 0 for none
  uint64_t reset_cycles = 5;
};

void apply_inputs(Bench<Vapd_tb_frontend> &bench, const FrontendConfig &config, int32_t adc, int32_t doppler, int state) {
  bench->adc_sample = static_cast<uint16_t>(adc) & 0xfff;
  bench->cfg_if_word = config.if_word;
  bench->cfg_agc_ref = config.agc_ref;
  bench->cfg_agc_shift = config.agc_shift;
  bench->cfg_vga_init = config.vga_init;
  bench->cfg_vga_freeze = config.vga_freeze;
  bench->cfg_settle_len = config.settle_len;
  bench->ctrl_state = state;
  bench->ctrl_entry = 0;
  bench->doppler = static_cast<uint32_t>(doppler);
}

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  CaseFile cases = load_case(context);

  // CASE SETTINGS
  Run run;
  run.cycles = cases.unsigned_integer("cycles", 200000);
  run.idle_cycles = cases.unsigned_integer("idle_cycles", 64);
  run.state = static_cast<int>(cases.integer("state", kAgcSettle));
  run.vga_loop = cases.integer("vga_loop", 0) != 0;
  run.frequency_writes = cases.unsigned_integer("frequency_writes", 0);
  run.idle_pulses = cases.unsigned_integer("idle_pulses", 0);
  run.agc_writes = cases.unsigned_integer("agc_writes", 0);
  run.spur_check = cases.integer("spur_check", 0) != 0;
  run.spur_limit_dbc = cases.real("spur_limit_dbc", -60.0);
  run.fft_size = cases.unsigned_integer("fft_size", 4096);
  run.reset_at = cases.unsigned_integer("reset_at", 0);
  run.reset_cycles = cases.unsigned_integer("reset_cycles", 5);

  FrontendConfig config;
  config.if_word = static_cast<uint32_t>(cases.unsigned_integer("if_word", 0x3D70A3D7));
  config.agc_ref = static_cast<uint32_t>(cases.unsigned_integer("agc_ref", 640));
  config.agc_shift = static_cast<uint32_t>(cases.unsigned_integer("agc_shift", 2));
  config.vga_init = static_cast<uint32_t>(cases.unsigned_integer("vga_init", 128));
  config.vga_freeze = cases.integer("vga_freeze", 0) != 0;
  config.settle_len = static_cast<uint32_t>(cases.unsigned_integer("settle_len", 2048));
  int32_t doppler = static_cast<int32_t>(cases.integer("doppler", 0));

  const uint64_t seed = cases.unsigned_integer("seed", 1);
  IfSource source(seed);
  const double carrier = config.if_word * kHzPerLsb;
  source.tone_amplitude = cases.real("tone_amplitude", 0.0);
  source.tone_frequency = carrier + cases.real("tone_offset", 0.0);
  source.bpsk_amplitude = cases.real("bpsk_amplitude", 0.0);
  source.bpsk_frequency = carrier + cases.real("bpsk_offset", 0.0);
  source.bpsk_chip_rate = cases.real("chip_rate", 3.08e6);
  source.noise_sigma = cases.real("noise_sigma", 0.0);
  const double input_gain = cases.real("input_gain", 1.0);
  RandomSource events(seed ^ 0x5bd1e995ull);

  std::printf("case %s seed %llu cycles %llu if_word 0x%08x doppler %d state %d vga_freeze %d\n",
              cases.path().c_str(), (unsigned long long)seed, (unsigned long long)run.cycles, config.if_word,
              doppler, run.state, config.vga_freeze);

  // EVENT SCHEDULE
  std::vector<uint64_t> write_cycles, idle_starts, agc_cycles;
  for (uint64_t n = 0; n < run.agc_writes; ++n) agc_cycles.push_back(events.range(1000, run.cycles - 1000));
  for (uint64_t n = 0; n < run.frequency_writes; ++n) write_cycles.push_back(events.range(1000, run.cycles - 1000));
  for (uint64_t n = 0; n < run.idle_pulses; ++n) idle_starts.push_back(events.range(run.idle_cycles + 1000, run.cycles - 1000));

  Bench<Vapd_tb_frontend> bench(context, run.cycles + run.reset_cycles + 100);
  FrontendModel model;
  uint64_t reset_checks = 0;
  Scoreboard board(std::atoi(plusarg(context, "report", "10").c_str()));
  uint64_t samples_compared = 0, vga_changes = 0, gain_changes = 0, saturated = 0, output_clipped = 0;
  uint32_t last_vga = config.vga_init, last_gain = 4096;
  std::vector<std::complex<double>> captured;
  const uint64_t trace = std::strtoull(plusarg(context, "trace", "0").c_str(), nullptr, 0);

  apply_inputs(bench, config, 0, doppler, kIdle);
  bench.reset();

  uint64_t idle_until = 0;
  for (uint64_t k = 0; k < run.cycles; ++k) {
    // RESET IN MID-RUN
    if (run.reset_at && k == run.reset_at) {
      bench->rst_n = 0;
      for (uint64_t n = 0; n < run.reset_cycles; ++n) {
        bench.tick();
        ++reset_checks;
        board.check(!bench->bb_valid && bench->vga_gain == 128 && !bench->settled,
                    "reset cycle %llu: valid %d vga %u settled %d", (unsigned long long)n, bench->bb_valid,
                    bench->vga_gain, bench->settled);
      }
      bench->rst_n = 1;
      model = FrontendModel();
      last_vga = 128;
      last_gain = 4096;
    }

    // STIMULUS FOR EDGE k
    for (uint64_t at : write_cycles) {
      if (at == k) {
        if (events.bit()) config.if_word += static_cast<uint32_t>(events.range(-2000000, 2000000));
        doppler = static_cast<int32_t>(events.range(-800000, 800000));
      }
    }
    for (uint64_t at : idle_starts)
      if (at == k) idle_until = k + events.range(1, 40);
    for (uint64_t at : agc_cycles) {
      if (at == k) {
        config.agc_ref = static_cast<uint32_t>(events.range(100, 1000));
        config.agc_shift = static_cast<uint32_t>(events.range(1, 6));
        config.vga_freeze = events.bit();
        config.settle_len = static_cast<uint32_t>(events.range(256, 4096));
      }
    }
    const int state = (k < run.idle_cycles || k < idle_until) ? kIdle : run.state;

    double gain = input_gain;
    if (run.vga_loop) gain *= std::pow(10.0, 0.25 * (static_cast<int>(bench->vga_gain) - 128) / 20.0);
    source.gain = gain;
    const int32_t adc = static_cast<int32_t>(source.next());
    if (adc == 2047 || adc == -2048) ++saturated;

    apply_inputs(bench, config, adc, doppler, state);
    bench.tick();
    model.edge(adc, doppler, state == kIdle, config);

    // COMPARE
    const bool valid = bench->bb_valid;
    const int32_t re = static_cast<int32_t>(signed_bits_of(bench->bb_re, 0, 12));
    const int32_t im = static_cast<int32_t>(signed_bits_of(bench->bb_im, 0, 12));
    board.check(valid == model.valid(), "edge %llu valid %d expected %d", (unsigned long long)k, valid, model.valid());
    board.check(re == model.sample().re && im == model.sample().im, "edge %llu sample %d%+dj expected %d%+dj",
                (unsigned long long)k, re, im, model.sample().re, model.sample().im);
    board.check(bench->vga_gain == model.vga() && bench->status_vga_gain == model.vga(),
                "edge %llu vga %u status %u expected %u", (unsigned long long)k, bench->vga_gain,
                bench->status_vga_gain, model.vga());
    board.check(bench->status_digital_gain == model.gain(), "edge %llu digital gain %u expected %u",
                (unsigned long long)k, bench->status_digital_gain, model.gain());
    board.check(bench->settled == model.settled(), "edge %llu settled %d expected %d", (unsigned long long)k,
                bench->settled, model.settled());
    if (model.valid()) {
      if (samples_compared < trace)
        std::printf("sample %llu rtl %d%+dj model %d%+dj gain %u\n", (unsigned long long)samples_compared, re, im,
                    model.sample().re, model.sample().im, model.gain());
      ++samples_compared;
      const BasebandSample &z = model.sample();
      if (z.re == 2047 || z.re == -2048 || z.im == 2047 || z.im == -2048) ++output_clipped;
      board.check(bench->status_level == model.level(), "sample %llu level %u expected %u",
                  (unsigned long long)model.outputs() - 1, bench->status_level, model.level());
      if (run.spur_check && captured.size() < run.fft_size && model.outputs() > 64)
        captured.emplace_back(re, im);
    }
    if (model.vga() != last_vga) ++vga_changes;
    if (model.gain() != last_gain) ++gain_changes;
    last_vga = model.vga();
    last_gain = model.gain();
  }

  std::printf("compared %llu baseband samples and %llu cycles of VGA word, gain and settled flag\n",
              (unsigned long long)samples_compared, (unsigned long long)run.cycles);
  std::printf("stimulus: %llu frequency writes, %llu AGC writes, %llu idle pulses, %llu clipped ADC samples, %llu clipped outputs, "
              "%llu VGA steps, %llu gain updates, final VGA %u gain %u settled %d\n",
              (unsigned long long)write_cycles.size(), (unsigned long long)agc_cycles.size(),
              (unsigned long long)idle_starts.size(),
              (unsigned long long)saturated, (unsigned long long)output_clipped, (unsigned long long)vga_changes,
              (unsigned long long)gain_changes, model.vga(), model.gain(), model.settled());
  if (run.reset_at) std::printf("reset in mid-run at cycle %llu, %llu cycles checked in reset\n",
                              (unsigned long long)run.reset_at, (unsigned long long)reset_checks);
  std::printf("checks %llu, mismatches %llu\n", (unsigned long long)board.compared(),
              (unsigned long long)board.mismatches());

  // SPUR MEASUREMENT
  bool spur_ok = true;
  if (run.spur_check) {
    if (captured.size() < run.fft_size) finish_fail("only %zu samples captured for the spur check", captured.size());
    const SpurResult spur = worst_spur(power_spectrum(captured));
    const double bin_hz = kSampleRate / 16.0 / static_cast<double>(run.fft_size);
    auto signed_bin = [&](size_t bin) {
      return bin < run.fft_size / 2 ? static_cast<double>(bin) : static_cast<double>(bin) - run.fft_size;
    };
    std::printf("spectrum: carrier at %.0f Hz, worst spur at %.0f Hz is %.1f dBc, limit %.1f dBc\n",
                signed_bin(spur.carrier_bin) * bin_hz, signed_bin(spur.spur_bin) * bin_hz, spur.spur_dbc,
                run.spur_limit_dbc);
    spur_ok = spur.spur_dbc < run.spur_limit_dbc;
  }

  if (board.mismatches()) finish_fail("%llu mismatches against the model", (unsigned long long)board.mismatches());
  if (samples_compared == 0) finish_fail("no baseband sample compared");
  if (!spur_ok) finish_fail("spur above the limit");
  std::printf("PASS\n");
  return 0;
}
