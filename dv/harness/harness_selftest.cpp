#include "harness_selftest.h"

#include <cmath>
#include <complex>
#include <vector>

#include "check.h"

namespace apd {

namespace {

constexpr double kTwoPi = 6.283185307179586476925286766559;

void check_code_pair(const CodeSpec& code) {
  Lfsr first(code.lfsr1_stages, code.lfsr1_taps, code.lfsr1_init);
  Lfsr second(code.lfsr2_stages, code.lfsr2_taps, code.lfsr2_init);
  const uint64_t full1 = (1ull << code.lfsr1_stages) - 1;
  const uint64_t full2 = (1ull << code.lfsr2_stages) - 1;
  const uint64_t period1 = lfsr_period(first, full1);
  const uint64_t period2 = lfsr_period(second, full2);
  CHECK(period1 == full1, "LFSR1 period %llu, expected maximal %llu",
        static_cast<unsigned long long>(period1), static_cast<unsigned long long>(full1));
  CHECK(period2 == full2, "LFSR2 period %llu, expected maximal %llu",
        static_cast<unsigned long long>(period2), static_cast<unsigned long long>(full2));

  // Preferred pair: the cross-correlation takes only -1, -t and t-2
  if (code.gold && code.lfsr1_stages == code.lfsr2_stages && code.period == full1) {
    const unsigned stages = code.lfsr1_stages;
    const int bound = 1 + (1 << ((stages + 2) / 2));
    std::vector<int> one(full1), two(full1);
    for (uint64_t chip = 0; chip < full1; ++chip) {
      one[chip] = first.step() ? -1 : 1;
      two[chip] = second.step() ? -1 : 1;
    }
    size_t bad = 0;
    for (uint64_t shift = 0; shift < full1; ++shift) {
      int sum = 0;
      for (uint64_t chip = 0; chip < full1; ++chip) sum += one[chip] * two[(chip + shift) % full1];
      bad += (sum == -1 || sum == -bound || sum == bound - 2) ? 0 : 1;
    }
    CHECK(bad == 0, "%zu shifts of the LFSR pair fall outside the Gold values {-1, %d, %d}", bad,
          -bound, bound - 2);
    Report::get().note("harness: code pair maximal, Gold cross-correlation within {-1, %d, %d}",
                       -bound, bound - 2);
  }

  const std::vector<uint8_t> chips = make_code(code);
  Lfsr replay1(code.lfsr1_stages, code.lfsr1_taps, code.lfsr1_init);
  Lfsr replay2(code.lfsr2_stages, code.lfsr2_taps, code.lfsr2_init);
  size_t wrong = 0;
  for (uint32_t chip = 0; chip < code.period; ++chip) {
    const unsigned expected = replay1.step() ^ (code.gold ? replay2.step() : 0u);
    wrong += chips[chip] != expected ? 1 : 0;
  }
  CHECK(wrong == 0, "code table differs from the LFSR pair in %zu chips", wrong);
}

// Despreads an unmodulated code with the known carrier and measures the
// coherent SNR of blocks, which is 2 T C/N0 for a block of length T.
void check_cn0(const CodeSpec& code, const SignalConfig& base, uint64_t seed) {
  SignalConfig config = base;
  config.doppler = 0.0;
  config.doppler_rate = 0.0;
  config.fades.clear();
  config.phase_steps.clear();
  config.data_mode = DataMode::none;
  config.carrier_phase = 0.7;
  config.noise_rms = 64.0;
  config.cn0_dbhz = 60.0;
  const std::vector<uint8_t> chips = make_code(code);
  IfGenerator generator(config, chips, seed);

  const size_t block = 1000;
  const size_t blocks = 2000;
  std::vector<std::complex<double>> sums(blocks);
  for (size_t index = 0; index < blocks; ++index) {
    std::complex<double> sum = 0.0;
    for (size_t sample = 0; sample < block; ++sample) {
      const double time = generator.time();
      double position = config.code_offset + config.chip_rate * time;
      position = std::fmod(position, static_cast<double>(chips.size()));
      const double chip = chips[static_cast<size_t>(position)] ? -1.0 : 1.0;
      const double phase = kTwoPi * std::fmod(config.if_frequency * time, 1.0);
      const double value = generator.next(128);
      sum += value * chip * std::complex<double>(std::cos(phase), -std::sin(phase));
    }
    sums[index] = sum;
  }
  std::complex<double> mean = 0.0;
  for (const auto& sum : sums) mean += sum;
  mean /= static_cast<double>(blocks);
  double spread = 0.0;
  for (const auto& sum : sums) spread += std::norm(sum - mean);
  spread /= static_cast<double>(blocks - 1);

  // Each of I and Q carries half the spread
  const double snr = std::norm(mean) / (0.5 * spread);
  const double block_time = block / config.sample_rate;
  const double measured = 10.0 * std::log10(snr / (2.0 * block_time));
  CHECK(std::fabs(measured - config.cn0_dbhz) < 0.3, "C/N0 measured %.2f dB-Hz, set %.2f",
        measured, config.cn0_dbhz);
  const double phase = std::arg(mean);
  CHECK(std::fabs(phase - config.carrier_phase) < 0.05,
        "carrier phase measured %.3f rad, set %.3f", phase, config.carrier_phase);
  Report::get().note("harness: C/N0 set %.2f, measured %.2f dB-Hz over %zu blocks",
                     config.cn0_dbhz, measured, blocks);
}

void check_vga(const CodeSpec& code, const SignalConfig& base, uint64_t seed) {
  SignalConfig config = base;
  config.signal = false;
  config.noise_rms = 100.0;
  const std::vector<uint8_t> chips = make_code(code);

  // Gain law from the rms of noise at two words
  IfGenerator flat(config, chips, seed);
  IfGenerator raised(config, chips, seed);
  double power_flat = 0.0, power_raised = 0.0;
  const size_t samples = 400000;
  for (size_t index = 0; index < samples; ++index) {
    const double low = flat.next(128);
    const double high = raised.next(168);
    power_flat += low * low;
    power_raised += high * high;
  }
  const double ratio_db = 10.0 * std::log10(power_raised / power_flat);
  CHECK(std::fabs(ratio_db - 10.0) < 0.05, "VGA word 168 against 128 gives %.3f dB, expected 10",
        ratio_db);

  // Delay from the VGA word to the first sample it scales
  IfGenerator steady(config, chips, seed);
  IfGenerator stepped(config, chips, seed);
  const uint64_t change = 1000;
  int64_t first_difference = -1;
  for (uint64_t cycle = 0; cycle < change + 200 && first_difference < 0; ++cycle) {
    const int a = steady.next(128);
    const int b = stepped.next(cycle >= change ? 200 : 128);
    if (a != b) first_difference = static_cast<int64_t>(cycle);
  }
  CHECK(first_difference == static_cast<int64_t>(change + config.vga_delay),
        "VGA step at cycle %llu first changes sample %lld, expected %llu",
        static_cast<unsigned long long>(change), static_cast<long long>(first_difference),
        static_cast<unsigned long long>(change + config.vga_delay));
  Report::get().note("harness: VGA law %.3f dB for +40 words, delay %u cycles", ratio_db,
                     config.vga_delay);
}

// Noise-free despread halves: symbol 0 is (+, -) and symbol 1 is (-, +)
void check_manchester(const CodeSpec& code, const SignalConfig& base, uint64_t seed) {
  SignalConfig config = base;
  config.noise = false;
  config.doppler = 0.0;
  config.doppler_rate = 0.0;
  config.fades.clear();
  config.phase_steps.clear();
  config.data_mode = DataMode::random;
  config.carrier_phase = 0.0;
  config.symbol_offset = 0.0;
  const std::vector<uint8_t> chips = make_code(code);
  IfGenerator generator(config, chips, seed);

  const size_t symbols = 200;
  const double half_samples = config.sample_rate / (2.0 * config.symbol_rate);
  std::vector<double> halves(2 * symbols + 2, 0.0);
  const uint64_t total = static_cast<uint64_t>(2 * symbols * half_samples);
  for (uint64_t cycle = 0; cycle < total; ++cycle) {
    const double time = generator.time();
    const size_t half = static_cast<size_t>(time * 2.0 * config.symbol_rate);
    double position = std::fmod(config.code_offset + config.chip_rate * time,
                                static_cast<double>(chips.size()));
    const double chip = chips[static_cast<size_t>(position)] ? -1.0 : 1.0;
    const double carrier = std::cos(kTwoPi * std::fmod(config.if_frequency * time, 1.0));
    halves[half] += generator.next(128) * chip * carrier;
  }
  size_t wrong = 0;
  for (size_t symbol = 0; symbol + 1 < symbols; ++symbol) {
    const double sign = generator.symbols()[symbol] ? -1.0 : 1.0;
    wrong += (sign * halves[2 * symbol] > 0.0 && sign * halves[2 * symbol + 1] < 0.0) ? 0 : 1;
  }
  CHECK(wrong == 0, "%zu of %zu symbols break the Bi-phase-L convention", wrong, symbols - 1);
  Report::get().note("harness: Bi-phase-L halves follow the convention over %zu symbols",
                     symbols - 1);
}

// The ideal receiver on noisy samples makes the errors of ideal BPSK
void check_reference_receiver(const CodeSpec& code, const SignalConfig& base, uint64_t seed) {
  SignalConfig config = base;
  config.doppler = 1000.0;
  config.doppler_rate = 0.0;
  config.fades.clear();
  config.phase_steps.clear();
  config.data_mode = DataMode::random;
  config.cn0_dbhz = 55.0;
  IfGenerator generator(config, make_code(code), seed);
  const size_t symbols = 2000;
  while (generator.reference_decisions().size() < symbols + 1) generator.next(128);

  const double es_n0 = config.cn0_dbhz - 10.0 * std::log10(config.symbol_rate);
  const double rate = 0.5 * std::erfc(std::sqrt(std::pow(10.0, es_n0 / 10.0)));
  const double mean = rate * symbols;
  const size_t errors = generator.reference_errors(1, symbols + 1);
  CHECK(std::fabs(errors - mean) < 4.0 * std::sqrt(mean) + 1.0,
        "ideal receiver made %zu errors in %zu symbols at %.2f dB Es/N0, expected %.1f", errors,
        symbols, es_n0, mean);
  Report::get().note("harness: ideal receiver %zu errors in %zu symbols at Es/N0 %.2f dB "
                     "(BPSK expects %.1f)",
                     errors, symbols, es_n0, mean);
}

}  // namespace

void run_harness_selftest(const CodeSpec& code, const SignalConfig& base, uint64_t seed) {
  check_code_pair(code);
  check_cn0(code, base, seed);
  check_vga(code, base, seed);
  check_manchester(code, base, seed);
  check_reference_receiver(code, base, seed);
}

}  // namespace apd
