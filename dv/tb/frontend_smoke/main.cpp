// Directed sanity tests of the front end: a tone through the chain, and AGC settling on noise.
#include <verilated.h>

#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vapd_tb_frontend_smoke.h"
#include "check.h"
#include "options.h"
#include "rng.h"

namespace {

constexpr double kClock = 1e9 / 3.0;
constexpr double kBaseband = kClock / 16.0;
constexpr double kPi = 3.14159265358979323846;
constexpr int kStateIdle = 0;
constexpr int kStateAgcSettle = 1;
constexpr unsigned kFirstValidEdge = 54;

using Complex = std::complex<double>;

// Chain response from the documented coefficients, relative to its DC gain
double chain_response(double frequency) {
  const double cic[] = {1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1};
  const double halfband[] = {-15, 0, 84, 0, -296, 0, 1251, 2048, 1251, 0, -296, 0, 84, 0, -15};
  auto dtft = [](const double* taps, int count, double cycles) {
    Complex sum = 0.0;
    for (int k = 0; k < count; ++k) sum += taps[k] * std::polar(1.0, -2.0 * kPi * cycles * k);
    return std::abs(sum);
  };
  const double f = frequency / kClock;
  return dtft(cic, 13, f) / 256.0 * dtft(halfband, 15, 4.0 * f) / 4096.0 *
         dtft(halfband, 15, 8.0 * f) / 4096.0;
}

struct Bench {
  std::unique_ptr<VerilatedContext> context = std::make_unique<VerilatedContext>();
  std::unique_ptr<Vapd_tb_frontend_smoke> dut;
  uint64_t edge = 0;  // edges since reset release
  uint64_t last_valid = 0;
  uint64_t valids = 0;
  uint64_t cadence_errors = 0;
  std::FILE* dump = nullptr;

  explicit Bench(int argc, char** argv) {
    context->commandArgs(argc, argv);
    dut = std::make_unique<Vapd_tb_frontend_smoke>(context.get());
  }

  void reset() {
    edge = 0;
    last_valid = 0;
    valids = 0;
    dut->clk = 0;
    dut->rst_n = 0;
    dut->eval();
    for (int i = 0; i < 4; ++i) {
      dut->clk = 1;
      dut->eval();
      dut->clk = 0;
      dut->eval();
    }
    dut->rst_n = 1;
    dut->eval();
  }

  // One rising edge with the inputs already set, then the valid bookkeeping
  void step() {
    if (dump) {
      std::fprintf(dump, "c %d %u %d\n", static_cast<int16_t>(dut->adc_sample << 4) >> 4,
                   static_cast<uint32_t>(dut->cfg_if_word + static_cast<uint32_t>(dut->doppler)),
                   dut->ctrl_state);
    }
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    if (dut->bb_valid) {
      const uint64_t expected = valids == 0 ? kFirstValidEdge : last_valid + 16;
      if (edge != expected) ++cadence_errors;
      last_valid = edge;
      ++valids;
      if (dump) std::fprintf(dump, "v %d %d %u\n", re(), im(), dut->vga_gain);
    }
    ++edge;
  }

  int re() const { return static_cast<int16_t>(dut->bb_re << 4) >> 4; }
  int im() const { return static_cast<int16_t>(dut->bb_im << 4) >> 4; }
};

uint32_t frequency_word(double hertz) {
  return static_cast<uint32_t>(static_cast<int64_t>(std::llround(hertz / kClock * 4294967296.0)));
}

void configure(Bench& bench, const apd::Plusargs& args) {
  bench.dut->cfg_if_word = frequency_word(80e6);
  bench.dut->cfg_agc_ref = static_cast<uint16_t>(args.integer("agc_ref", 640));
  bench.dut->cfg_agc_shift = static_cast<uint8_t>(args.integer("agc_shift", 2));
  bench.dut->cfg_vga_init = static_cast<uint8_t>(args.integer("vga_init", 128));
  bench.dut->cfg_vga_freeze = 0;
  bench.dut->cfg_settle_len = static_cast<uint16_t>(args.integer("settle_len", 2048));
  bench.dut->ctrl_state = kStateIdle;
  bench.dut->doppler = 0;
  bench.dut->adc_sample = 0;
}

// A tone at 80 MHz + offset leaves at offset - Doppler with gain 4 |H|
void run_tone(Bench& bench, const apd::Plusargs& args) {
  const double amplitude = args.number("amplitude", 300.0);
  const double offset = args.number("offset", 1e6);
  const double doppler_hz = args.number("doppler", 0.0);
  const double step_hz = args.number("doppler_step", 0.0);
  const uint64_t samples = static_cast<uint64_t>(args.integer("samples", 4096));
  const uint64_t settle = 64;
  const uint64_t reset_at = static_cast<uint64_t>(args.integer("reset_at", 0));
  bool reset_done = reset_at == 0;

  bench.dut->doppler = static_cast<int32_t>(frequency_word(doppler_hz));
  std::vector<Complex> output;
  double phase = 0.0;
  const double input_frequency = 80e6 + offset;
  while (bench.valids < settle + samples) {
    bench.dut->adc_sample = static_cast<int16_t>(std::lround(amplitude * std::cos(phase))) & 0xfff;
    phase = std::fmod(phase + 2.0 * kPi * input_frequency / kClock, 2.0 * kPi);
    // A Doppler step mid-run exercises phase continuity; the fit uses the part after it
    if (step_hz != 0.0 && bench.edge == 16 * settle) {
      bench.dut->doppler = static_cast<int32_t>(frequency_word(doppler_hz + step_hz));
    }
    // A reset in mid-run must restart the chain with the same decimation phase
    if (!reset_done && bench.edge == reset_at) {
      reset_done = true;
      output.clear();
      bench.reset();
    }
    const uint64_t before = bench.valids;
    bench.step();
    if (bench.valids != before && bench.valids > settle + (step_hz != 0.0 ? settle : 0)) {
      output.emplace_back(bench.re(), bench.im());
    }
    if (bench.edge > 16 * (settle + samples) + 1000) break;
  }

  const uint32_t word = static_cast<uint32_t>(bench.dut->cfg_if_word) +
                        static_cast<uint32_t>(bench.dut->doppler);
  const double nco_frequency = word / 4294967296.0 * kClock;
  const double expected_frequency = input_frequency - nco_frequency;
  const double omega = 2.0 * kPi * expected_frequency / kBaseband;

  Complex rotation = 0.0;
  Complex fit = 0.0;
  for (size_t n = 0; n < output.size(); ++n) {
    fit += output[n] * std::polar(1.0, -omega * n);
    if (n > 0) rotation += output[n] * std::conj(output[n - 1]);
  }
  fit /= static_cast<double>(output.size());
  double residual = 0.0;
  for (size_t n = 0; n < output.size(); ++n) residual += std::norm(output[n] - fit * std::polar(1.0, omega * n));
  residual /= static_cast<double>(output.size());

  const double measured_frequency = std::arg(rotation) / (2.0 * kPi) * kBaseband;
  const double expected_amplitude = 4.0 * amplitude * chain_response(expected_frequency);
  const double spur_db = 10.0 * std::log10(residual / std::norm(fit));
  apd::Report::get().note("tone: %zu samples, frequency %.1f Hz (expected %.1f), amplitude %.2f "
                          "(expected %.2f), residual %.1f dBc",
                          output.size(), measured_frequency, expected_frequency, std::abs(fit),
                          expected_amplitude, spur_db);
  CHECK(output.size() == samples - (step_hz != 0.0 ? settle : 0), "collected %zu samples", output.size());
  CHECK(std::fabs(measured_frequency - expected_frequency) < 50.0, "tone frequency %.1f Hz, expected %.1f Hz",
        measured_frequency, expected_frequency);
  CHECK(std::fabs(std::abs(fit) / expected_amplitude - 1.0) < 0.01, "tone amplitude %.2f, expected %.2f",
        std::abs(fit), expected_amplitude);
  CHECK(spur_db < -50.0, "residual after the tone %.1f dBc", spur_db);
}

// White noise through a modelled VGA; the AGC must settle near the documented level
void run_agc(Bench& bench, const apd::Plusargs& args) {
  const double noise_rms = args.number("noise_rms", 256.0);
  const uint64_t limit = static_cast<uint64_t>(args.integer("cycles", 1500000));
  const unsigned vga_delay = 16;
  const uint64_t idle_at = static_cast<uint64_t>(args.integer("idle_at", 0));
  const uint64_t resume_at = static_cast<uint64_t>(args.integer("resume_at", 0));
  apd::Rng rng(static_cast<uint64_t>(args.integer("seed", 7)), "frontend_smoke.noise");

  std::vector<unsigned> vga_line(vga_delay + 1, 128);
  size_t vga_index = 0;
  uint64_t settled_edge = 0;
  int64_t clipped = 0;
  while (bench.edge < limit) {
    vga_line[vga_index] = bench.dut->vga_gain;
    vga_index = (vga_index + 1) % vga_line.size();
    const double gain = std::pow(10.0, 0.25 * (static_cast<double>(vga_line[vga_index]) - 128.0) / 20.0);
    double value = std::nearbyint(gain * noise_rms * rng.normal());
    if (value > 2047.0 || value < -2048.0) ++clipped;
    value = std::fmin(2047.0, std::fmax(-2048.0, value));
    bench.dut->adc_sample = static_cast<int16_t>(value) & 0xfff;
    if (bench.edge == 1000 || (resume_at != 0 && bench.edge == resume_at)) bench.dut->ctrl_state = kStateAgcSettle;
    if (idle_at != 0 && bench.edge == idle_at) bench.dut->ctrl_state = kStateIdle;
    bench.step();
    if (bench.dut->settled && settled_edge == 0) {
      settled_edge = bench.edge;
      break;
    }
  }

  const unsigned vga = bench.dut->vga_gain;
  const unsigned level = bench.dut->status_level;
  const unsigned gain = bench.dut->status_gain;
  const unsigned reference = bench.dut->cfg_agc_ref;
  apd::Report::get().note("agc: settled at edge %llu (%.3f ms), VGA %u, level %u, gain %u, ADC clipped %lld",
                          static_cast<unsigned long long>(settled_edge), settled_edge / kClock * 1e3, vga,
                          level, gain, static_cast<long long>(clipped));
  CHECK(settled_edge != 0, "AGC did not settle within %llu cycles", static_cast<unsigned long long>(limit));
  CHECK(level * 8 >= reference * 7 && level * 8 <= reference * 9, "level %u against reference %u", level,
        reference);
  CHECK(gain >= 3867 && gain <= 4339, "digital gain %u outside the VGA dead zone", gain);
  // ADC rms of 308 LSB for the default reference, from the documented chain gain
  const double target_db = 20.0 * std::log10(reference / 1.5958 / 1.302 / noise_rms);
  const double expected_vga = 128.0 + 4.0 * target_db;
  CHECK(std::fabs(vga - expected_vga) <= 3.0, "VGA word %u, expected %.1f", vga, expected_vga);

  // Back to IDLE resets the loop
  bench.dut->ctrl_state = kStateIdle;
  bench.step();
  CHECK(bench.dut->vga_gain == bench.dut->cfg_vga_init, "VGA word %u after IDLE", bench.dut->vga_gain);
  CHECK(bench.dut->status_gain == 4096, "digital gain %u after IDLE", bench.dut->status_gain);
  CHECK(!bench.dut->settled, "settled still asserted after IDLE");
}

}  // namespace

int main(int argc, char** argv) {
  const apd::Plusargs args(argc, argv);
  Bench bench(argc, argv);
  const std::string test = args.text("test", "tone");
  const std::string dump_path = args.text("dump", "");
  if (!dump_path.empty()) bench.dump = std::fopen(dump_path.c_str(), "w");

  configure(bench, args);
  bench.reset();
  if (test == "tone") {
    run_tone(bench, args);
  } else if (test == "agc") {
    run_agc(bench, args);
  } else {
    apd::Report::get().fail("unknown test %s", test.c_str());
  }

  apd::Report::get().note("valid strobes %llu, cadence errors %llu", static_cast<unsigned long long>(bench.valids),
                          static_cast<unsigned long long>(bench.cadence_errors));
  CHECK(bench.valids > 0 && bench.cadence_errors == 0, "valid strobe not one cycle in 16 from edge %u",
        kFirstValidEdge);
  if (bench.dump) std::fclose(bench.dump);
  bench.dut->final();
  return apd::Report::get().finish();
}
