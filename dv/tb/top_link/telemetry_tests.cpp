#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "esn0_bias.h"
#include "expect.h"
#include "link_common.h"

namespace apd {

namespace {

constexpr uint32_t kNoRatio = 0x8000;
constexpr double kDopplerLsb = 0.0776102;  // Hz per Doppler word LSB
constexpr double kArithmeticDb = 0.02;
constexpr double kArithmeticHz = 0.07;
constexpr double kImplementationLossDb = 0.3;  // Es/N0 margin of the symbol-error target
constexpr unsigned kTickSyncCycles = 3;

// A baseband sample i stands for ADC sample 16 i - 75 (group delay of the CIC and both
// halfbands) and leaves the front end after edge 16 i + 54, so the replica of the latest
// sample describes the code about 130 cycles before the cycle it is produced in.
constexpr double kReplicaAgeCycles = 130.0;
constexpr double kPhaseToleranceHalfChips = 2.0;

double q88(uint32_t field) { return static_cast<int16_t>(field & 0xffffu) / 256.0; }

// TLM_DOPPLER follows the averaged Doppler word, which no register shows, so only its accuracy
// against the stimulus is checked. +doppler_average=0 compares it with the instantaneous word.
bool doppler_matches(double telemetry_hz, double word_hz, double early_word_hz) {
  if (link_number("doppler_average", 1) != 0) return true;
  return std::fabs(telemetry_hz - word_hz) <= kArithmeticHz ||
         std::fabs(telemetry_hz - early_word_hz) <= kArithmeticHz;
}

struct Sample {
  double cn0, esn0, doppler, doppler_word_hz, metric;
  double true_doppler, phase_error;
  bool valid;
};

double esn0_of_metric(double m) { return 10.0 * std::log10(2.0 * m / (1.0 - m)); }

// Expected ratios of a raw Es/N0 with the bias correction, matched against either table entry
// near a grid edge
bool corrected_matches(double raw_db, double symbol_rate, const Sample& sample, double slack,
                       double* esn0, double* cn0) {
  const auto entries = esn0_entries(raw_db);
  for (const int entry : {entries.first, entries.second}) {
    *esn0 = raw_db + esn0_entry_correction_db(entry);
    *cn0 = *esn0 + 10.0 * std::log10(symbol_rate);
    if (std::fabs(sample.esn0 - *esn0) <= slack && std::fabs(sample.cn0 - *cn0) <= slack) {
      return true;
    }
  }
  return false;
}

// Received code position in chips at a given ADC cycle, as the harness builds it
double true_chips(const SignalConfig& signal, double cycle, double period) {
  const double time = cycle / signal.sample_rate;
  const double doppler_integral = signal.doppler * time + 0.5 * signal.doppler_rate * time * time;
  const double chips = signal.code_offset + signal.chip_rate * (time + doppler_integral /
                                                                          signal.rf_frequency);
  return std::fmod(chips, period);
}

// Raises tick and returns the cycle of its synchronized edge
uint64_t pulse_tick(TopBench& bench) {
  bench.set_tick_input(true);
  const uint64_t edge = bench.cycle() + kTickSyncCycles;
  bench.run(4);
  bench.set_tick_input(false);
  bench.run(4);
  return edge;
}

}  // namespace

void test_telemetry(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(1.0);
  const SignalConfig& signal = setup.signal;
  const double period = setup.code.period;

  // NO ESTIMATE BEFORE LOCK
  bench.hardware_reset(20);
  bench.run(8);
  if (!chain.program()) return;
  chain.clear_causes();
  chain.enable(true);
  if (!link.run_until(APD_STATE_PN_SEARCH, link.cycles(2.0))) return;
  bench.run(5000);
  pulse_tick(bench);
  const uint32_t early_ratio = bench.read(APD_TLM_RATIO);
  const uint32_t early_phase = bench.read(APD_TLM_CODE_PHASE);
  CHECK(APD_GET(early_phase, APD_TLM_CODE_PHASE_VALID) == 0, "telemetry valid in PN_SEARCH");
  CHECK(APD_GET(early_ratio, APD_TLM_RATIO_CN0) == kNoRatio &&
            APD_GET(early_ratio, APD_TLM_RATIO_ESN0) == kNoRatio,
        "TLM_RATIO 0x%08x before the first long dump", early_ratio);

  // SNAPSHOTS IN DATA_VALID
  if (!link.run_until(APD_STATE_DATA_VALID, link.cycles(40.0))) {
    CHECK(false, "DATA_VALID not reached");
    return;
  }
  const uint32_t lock_len = bench.read(APD_CR_LOCK_LEN + APD_ACTIVE_OFFSET);
  const unsigned verify_len = APD_GET(lock_len, APD_CR_LOCK_LEN_VERIFY_LEN);
  const uint32_t hsym_rate = bench.read(APD_SS_HSYM_RATE + APD_ACTIVE_OFFSET);
  const double symbol_rate = hsym_rate * (signal.sample_rate / 16.0) / 8589934592.0;
  const double half_symbol_cycles = signal.sample_rate / (2.0 * signal.symbol_rate);
  const uint64_t spacing = static_cast<uint64_t>(verify_len * half_symbol_cycles) + 977;
  const unsigned count = static_cast<unsigned>(link_number("snapshots", 12));

  std::vector<Sample> samples;
  unsigned ratio_wrong = 0, doppler_wrong = 0, phase_wrong = 0, invalid = 0;
  for (unsigned index = 0; index < count; ++index) {
    bench.run(spacing);
    const uint64_t edge = pulse_tick(bench);
    const uint32_t ratio = bench.read(APD_TLM_RATIO);
    const uint32_t doppler = bench.read(APD_TLM_DOPPLER);
    const uint32_t phase = bench.read(APD_TLM_CODE_PHASE);
    const int32_t word = static_cast<int32_t>(bench.read(APD_CR_DOPPLER));
    const int16_t metric = static_cast<int16_t>(APD_GET(bench.read(APD_CR_LOCK), APD_CR_LOCK_METRIC));

    Sample sample;
    sample.valid = APD_GET(phase, APD_TLM_CODE_PHASE_VALID) != 0;
    sample.cn0 = q88(APD_GET(ratio, APD_TLM_RATIO_CN0));
    sample.esn0 = q88(APD_GET(ratio, APD_TLM_RATIO_ESN0));
    sample.doppler = static_cast<int32_t>(doppler) / 16.0;
    sample.doppler_word_hz = word * kDopplerLsb;
    sample.metric = metric / 32768.0;
    sample.true_doppler = signal.doppler + signal.doppler_rate * edge / signal.sample_rate;
    const double expected_phase =
        2.0 * true_chips(signal, static_cast<double>(edge) - kReplicaAgeCycles, period);
    double error = APD_GET(phase, APD_TLM_CODE_PHASE_PHASE) - expected_phase;
    error = std::remainder(error, 2.0 * period);
    sample.phase_error = error;
    invalid += sample.valid ? 0 : 1;

    // ARITHMETIC AGAINST THE UNIT STATUS OF THE SAME SNAPSHOT
    const double m = sample.metric;
    if (m > 0.0 && m < 1.0) {
      double esn0 = 0.0, cn0 = 0.0;
      const double slack = kArithmeticDb + 1.0 / 256.0;
      if (!corrected_matches(esn0_of_metric(m), symbol_rate, sample, slack, &esn0, &cn0)) {
        ++ratio_wrong;
        std::printf("snapshot %u: m %.5f gives Es/N0 %.3f and C/N0 %.3f dB, read %.3f and %.3f\n",
                    index, m, esn0, cn0, sample.esn0, sample.cn0);
      }
    }
    if (!doppler_matches(sample.doppler, sample.doppler_word_hz, sample.doppler_word_hz)) {
      ++doppler_wrong;
    }
    if (std::fabs(error) > kPhaseToleranceHalfChips) ++phase_wrong;
    std::printf("snapshot %u: C/N0 %.3f Es/N0 %.3f (m %.4f) Doppler %.2f Hz (word %.2f, true "
                "%.2f) phase error %.2f half-chips\n",
                index, sample.cn0, sample.esn0, m, sample.doppler, sample.doppler_word_hz,
                sample.true_doppler, error);
    samples.push_back(sample);
  }
  std::fflush(stdout);

  // STATISTICS AGAINST THE STIMULUS
  double esn0_sum = 0.0, cn0_sum = 0.0, doppler_sum = 0.0, doppler_square = 0.0, phase_sum = 0.0;
  for (const Sample& sample : samples) {
    esn0_sum += sample.esn0;
    cn0_sum += sample.cn0;
    const double error = sample.doppler - sample.true_doppler;
    doppler_sum += error;
    doppler_square += error * error;
    phase_sum += sample.phase_error;
  }
  const double n = static_cast<double>(samples.size());
  const double true_esn0 = es_n0_db(signal.cn0_dbhz, signal.symbol_rate);
  const double ratio = std::pow(10.0, true_esn0 / 10.0);
  const double true_m = ratio / (2.0 + ratio);
  const double spread = 4.34 / (true_m * (1.0 - true_m) * std::sqrt(verify_len));
  const double margin = 3.0 * spread / std::sqrt(n);
  const double esn0_error = esn0_sum / n - true_esn0;
  const double cn0_error = cn0_sum / n - signal.cn0_dbhz;
  const double doppler_mean = doppler_sum / n;
  const double doppler_spread =
      std::sqrt(std::max(0.0, doppler_square / n - doppler_mean * doppler_mean));
  Report::get().note("telemetry over %zu snapshots: Es/N0 error %+.3f dB, C/N0 error %+.3f dB "
                     "(allowed -%.2f to +%.2f), Doppler error %+.2f Hz (rms spread %.2f Hz), "
                     "code phase error %+.2f half-chips",
                     samples.size(), esn0_error, cn0_error, kImplementationLossDb + margin,
                     margin, doppler_mean, doppler_spread, phase_sum / n);
  CHECK(invalid == 0, "%u snapshots in DATA_VALID not valid", invalid);
  CHECK(ratio_wrong <= 1, "%u snapshots disagree with the lock metric", ratio_wrong);
  CHECK(doppler_wrong <= samples.size() / 4, "%u snapshots disagree with the Doppler word",
        doppler_wrong);
  CHECK(phase_wrong == 0, "%u code phase snapshots more than %.1f half-chips off", phase_wrong,
        kPhaseToleranceHalfChips);
  CHECK(esn0_error <= margin && esn0_error >= -kImplementationLossDb - margin,
        "mean Es/N0 %+.3f dB off the stimulus", esn0_error);
  CHECK(cn0_error <= margin + kArithmeticDb && cn0_error >= -kImplementationLossDb - margin,
        "mean C/N0 %+.3f dB off the stimulus", cn0_error);
  CHECK(std::fabs(doppler_mean) <= 3.0 * doppler_spread / std::sqrt(n) + kArithmeticHz,
        "mean Doppler %+.2f Hz off the stimulus", doppler_mean);
}

namespace {

constexpr double kJitterReference[2][2] = {{48.7, 28.0}, {54.7, 8.0}};  // dB-Hz, 2φ deg rms
constexpr double kConfidenceSigmas = 2.576;                            // two-sided 99 %
constexpr uint64_t kEarlySnapshotCycles = 150;

// 2φ jitter at the limits of the requirements, log-linear between the two stated points
double jitter_limit_degrees(double cn0_dbhz) {
  const double slope = (std::log10(kJitterReference[1][1]) - std::log10(kJitterReference[0][1])) /
                       (kJitterReference[1][0] - kJitterReference[0][0]);
  return std::pow(10.0, std::log10(kJitterReference[0][1]) +
                            slope * (cn0_dbhz - kJitterReference[0][0]));
}


// Carrier recovery back on its design-point settings (the register reset values), for which the
// bias of the estimate is specified. Every carrier field is a run-time one.
bool apply_carrier_reset(Link& link) {
  TopBench& bench = link.bench();
  size_t count = 0;
  for (const ConfigRegister& reg : config_registers()) {
    if (std::string(reg.name).compare(0, 3, "CR_") != 0) continue;
    if (!CHECK(reg.structural == 0, "%s has structural fields", reg.name)) return false;
    bench.write(reg.address, reg.reset);
    ++count;
  }
  const bool accepted = link.apply();
  Report::get().note("carrier recovery set to its %zu reset registers at %.3f ms", count,
                     link.now_ms());
  return CHECK(accepted, "apply of the carrier reset values refused");
}

// Upper quantile of the chi-square distribution with k degrees of freedom (Wilson-Hilferty)
double chi_square_upper(double k, double z) {
  const double term = 2.0 / (9.0 * k);
  return k * std::pow(1.0 - term + z * std::sqrt(term), 3.0);
}

}  // namespace

void test_telemetry_level(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(1.0);
  const SignalConfig& signal = setup.signal;
  const double level = setup.measure_cn0;
  if (!CHECK(level > 0.0 && setup.track_registers.ok(),
             "telemetry level run needs +measure_cn0 and +track_registers")) {
    return;
  }

  // LOCK AT 60 DB-HZ, THEN THE LEVEL UNDER TEST
  if (!link.bring_up(link.cycles(40.0))) return;
  if (!chain.apply_runtime(setup.track_registers)) return;
  if (link_number("carrier_reset", 0) != 0 && !apply_carrier_reset(link)) return;
  bench.generator().set_cn0(level);
  bench.run(link.cycles(link_number("settle_ms", 10.0)));
  const uint64_t track_stop = bench.cycle() + link.cycles(40.0);
  while (link.poll() < APD_STATE_CARRIER_TRACK && bench.cycle() < track_stop) bench.run(512);
  if (!CHECK(link.state() >= APD_STATE_CARRIER_TRACK,
             "carrier tracking not reached at %.1f dB-Hz (state %s)", level,
             state_name(link.state()))) {
    return;
  }
  const uint32_t lock_len = bench.read(APD_CR_LOCK_LEN + APD_ACTIVE_OFFSET);
  const unsigned verify_len = APD_GET(lock_len, APD_CR_LOCK_LEN_VERIFY_LEN);
  const uint32_t hsym_rate = bench.read(APD_SS_HSYM_RATE + APD_ACTIVE_OFFSET);
  const double symbol_rate = hsym_rate * (signal.sample_rate / 16.0) / 8589934592.0;
  const double half_symbol_cycles = signal.sample_rate / (2.0 * signal.symbol_rate);
  const uint64_t spacing = static_cast<uint64_t>(verify_len * half_symbol_cycles) + 977;
  const unsigned count = static_cast<unsigned>(link_number("snapshots", 24));

  // ESTIMATES, ONE PER LONG DUMP
  std::vector<Sample> samples;
  unsigned invalid = 0, ratio_wrong = 0, doppler_wrong = 0, phase_wrong = 0;
  for (unsigned index = 0; index < count; ++index) {
    // The Doppler input of an estimate is sampled up to 132 cycles before the tick edge, and
    // the word changes at most once per half-symbol. A snapshot 150 cycles before the edge
    // therefore holds the only other word the estimate can show.
    bench.run(spacing);
    bench.write(APD_CTRL, chain.control() | APD_CTRL_SNAPSHOT_MASK);
    const uint64_t early_snapshot = bench.cycle();
    const int32_t early_word = static_cast<int32_t>(bench.read(APD_CR_DOPPLER));
    bench.run(early_snapshot + kEarlySnapshotCycles - kTickSyncCycles - bench.cycle());
    const uint64_t edge = pulse_tick(bench);
    const uint32_t ratio = bench.read(APD_TLM_RATIO);
    const uint32_t doppler = bench.read(APD_TLM_DOPPLER);
    const uint32_t phase = bench.read(APD_TLM_CODE_PHASE);
    const int32_t word = static_cast<int32_t>(bench.read(APD_CR_DOPPLER));
    const int16_t metric =
        static_cast<int16_t>(APD_GET(bench.read(APD_CR_LOCK), APD_CR_LOCK_METRIC));

    Sample sample;
    sample.valid = APD_GET(phase, APD_TLM_CODE_PHASE_VALID) != 0;
    sample.cn0 = q88(APD_GET(ratio, APD_TLM_RATIO_CN0));
    sample.esn0 = q88(APD_GET(ratio, APD_TLM_RATIO_ESN0));
    sample.doppler = static_cast<int32_t>(doppler) / 16.0;
    sample.doppler_word_hz = word * kDopplerLsb;
    sample.metric = metric / 32768.0;
    sample.true_doppler =
        signal.doppler + signal.doppler_rate * edge / signal.sample_rate - setup.if_offset;
    const double expected_phase =
        2.0 * true_chips(signal, static_cast<double>(edge) - kReplicaAgeCycles, setup.code.period);
    sample.phase_error = std::remainder(APD_GET(phase, APD_TLM_CODE_PHASE_PHASE) - expected_phase,
                                        2.0 * setup.code.period);

    // ARITHMETIC AGAINST THE LOCK METRIC OF THE SAME SNAPSHOT
    const double m = sample.metric;
    if (sample.valid && m > 0.0 && m < 1.0) {
      double esn0 = 0.0, cn0 = 0.0;
      const double slack = kArithmeticDb + 1.0 / 256.0;
      if (!corrected_matches(esn0_of_metric(m), symbol_rate, sample, slack, &esn0, &cn0)) {
        ++ratio_wrong;
        std::printf("estimate %u: m %.5f gives Es/N0 %.3f and C/N0 %.3f dB, read %.3f and %.3f\n",
                    index, m, esn0, cn0, sample.esn0, sample.cn0);
      }
    }
    if (!doppler_matches(sample.doppler, sample.doppler_word_hz, early_word * kDopplerLsb)) {
      ++doppler_wrong;
    }
    if (std::fabs(sample.phase_error) > kPhaseToleranceHalfChips) ++phase_wrong;
    std::printf("estimate %u: valid %d C/N0 %.3f Es/N0 %.3f (m %.4f) Doppler %.2f Hz (true %.2f) "
                "phase error %.2f half-chips, state %s\n",
                index, sample.valid ? 1 : 0, sample.cn0, sample.esn0, m, sample.doppler,
                sample.true_doppler, sample.phase_error, state_name(link.poll()));
    if (sample.valid) {
      samples.push_back(sample);
    } else {
      ++invalid;
    }
  }
  std::fflush(stdout);
  if (!CHECK(samples.size() >= 2, "only %zu valid estimates", samples.size())) return;

  // STATISTICS AGAINST THE STIMULUS
  const double n = static_cast<double>(samples.size());
  double esn0_sum = 0.0, esn0_square = 0.0, cn0_sum = 0.0;
  double doppler_sum = 0.0, doppler_square = 0.0, phase_sum = 0.0;
  for (const Sample& sample : samples) {
    esn0_sum += sample.esn0;
    esn0_square += sample.esn0 * sample.esn0;
    cn0_sum += sample.cn0;
    const double error = sample.doppler - sample.true_doppler;
    doppler_sum += error;
    doppler_square += error * error;
    phase_sum += sample.phase_error;
  }
  const double true_esn0 = es_n0_db(level, signal.symbol_rate);
  const double snr = std::pow(10.0, true_esn0 / 10.0);
  const double true_m = snr / (2.0 + snr);
  const double stated_spread = 4.34 / (true_m * (1.0 - true_m) * std::sqrt(verify_len));
  const double esn0_mean = esn0_sum / n;
  const double spread = std::sqrt(std::max(0.0, (esn0_square - n * esn0_mean * esn0_mean) /
                                                    (n - 1.0)));
  const double margin = kConfidenceSigmas * stated_spread / std::sqrt(n);

  // The stated bias limit holds the mean of the estimates within mean_limit_db of the stimulus.
  // Without it, the estimate may read low by E[cos 2φ] of the carrier jitter at the requirement's
  // limit and by the 0.3 dB implementation loss.
  const double jitter = jitter_limit_degrees(level) * M_PI / 180.0;
  const double jitter_db = true_esn0 - esn0_of_metric(true_m * std::exp(-jitter * jitter / 2.0));
  const double mean_limit = link_number("mean_limit_db", 0.0);
  const double allowed_high = mean_limit > 0.0 ? mean_limit : margin;
  const double allowed_low =
      mean_limit > 0.0 ? mean_limit : jitter_db + kImplementationLossDb + margin;
  const double spread_limit =
      stated_spread * std::sqrt(chi_square_upper(n - 1.0, kConfidenceSigmas) / (n - 1.0));
  const double esn0_error = esn0_mean - true_esn0;
  const double cn0_error = cn0_sum / n - level;
  const double doppler_mean = doppler_sum / n;
  const double doppler_spread =
      std::sqrt(std::max(0.0, doppler_square / n - doppler_mean * doppler_mean));
  Report::get().note("telemetry at %.1f dB-Hz over %zu estimates of %u half-symbols (%u not "
                     "valid): Es/N0 error %+.3f dB, C/N0 error %+.3f dB (allowed -%.2f to +%.2f), "
                     "Es/N0 spread %.3f dB (stated %.3f, at most %.3f over %zu estimates)",
                     level, samples.size(), verify_len, invalid, esn0_error, cn0_error,
                     allowed_low, allowed_high, spread, stated_spread, spread_limit,
                     samples.size());
  Report::get().note("Doppler error %+.2f Hz (rms spread %.2f Hz), code phase error %+.2f "
                     "half-chips", doppler_mean, doppler_spread, phase_sum / n);
  CHECK(invalid <= count / 8, "%u of %u estimates not valid at %.1f dB-Hz", invalid, count, level);
  CHECK(ratio_wrong == 0, "%u estimates disagree with the lock metric", ratio_wrong);
  CHECK(doppler_wrong == 0, "%u estimates disagree with the Doppler word", doppler_wrong);
  CHECK(phase_wrong == 0, "%u code phase estimates more than %.1f half-chips off", phase_wrong,
        kPhaseToleranceHalfChips);
  CHECK(esn0_error <= allowed_high && esn0_error >= -allowed_low,
        "mean Es/N0 %+.3f dB off the stimulus", esn0_error);
  CHECK(cn0_error <= allowed_high + kArithmeticDb && cn0_error >= -allowed_low - kArithmeticDb,
        "mean C/N0 %+.3f dB off the stimulus", cn0_error);
  if (link_number("spread_check", 0) != 0) {
    CHECK(spread <= spread_limit, "Es/N0 spread of one estimate %.3f dB, stated %.3f dB",
          spread, stated_spread);
  }
  CHECK(std::fabs(doppler_mean) <= kConfidenceSigmas * doppler_spread / std::sqrt(n) + kArithmeticHz,
        "mean Doppler %+.2f Hz off the stimulus", doppler_mean);
  if (link_number("doppler_average", 1) != 0) {
    double word_square = 0.0;
    for (const Sample& sample : samples) {
      const double error = sample.doppler_word_hz - sample.true_doppler;
      word_square += error * error;
    }
    const double word_rms = std::sqrt(word_square / n);
    const double average_rms = std::sqrt(doppler_square / n);
    Report::get().note("Doppler rms about the stimulus: telemetry %.2f Hz, Doppler word %.2f Hz",
                       average_rms, word_rms);
    CHECK(average_rms < word_rms, "averaged Doppler (%.2f Hz rms) no steadier than the word "
          "(%.2f Hz rms)", average_rms, word_rms);
  }
}

}  // namespace apd
