// Directed tests of the acquisition engine: a known code delay is searched, verified, slewed
// out and held, and every cell write is compared with a model written from doc/acq.rst.
#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vapd_tb_acq_smoke.h"
#include "check.h"
#include "options.h"
#include "rng.h"

namespace {

constexpr int kSlot = 16;
constexpr int kSlotPhase = 2;  // replica valid in this cycle of each slot
constexpr int kHypotheses = 4096;
constexpr int kGroups = 16;
constexpr uint64_t kCellMax = 0xffffffffull;
constexpr int kStateIdle = 0;
constexpr int kStateSearch = 2;
constexpr int kStateVerify = 3;
constexpr int kStatePullin = 4;
// The code line refills for 4096 half-chips after IDLE before the first dwell
constexpr uint64_t kFillCycles = 4096ull * 16 * 4;

int requantize(int value, int shift) {
  const int half = shift > 0 ? 1 << (shift - 1) : 0;
  int rounded = (value + half) >> shift;  // arithmetic shift on int
  return std::clamp(rounded, -7, 7);
}

// Test stand-in for the code generator: a half-chip NCO, a delay slew, and the received code
struct CodeSource {
  std::vector<uint8_t> chips;
  uint64_t rate = 0;  // 2^-48 half-chip per sample
  uint64_t phase = 0;
  int64_t prompt_half = 0;  // prompt half-chip register
  int64_t free_half = 0;    // the same without slews
  int64_t delay = 0;        // received code delay against the unslewed prompt
  int64_t slew_left = 0;
  int64_t slewed_total = 0;
  bool busy = false;
  uint64_t slew_end_cycle = 0;  // cycle in which busy last fell

  uint8_t chip(int64_t half) const {
    const int64_t period = static_cast<int64_t>(chips.size());
    int64_t index = half >= 0 ? half / 2 : (half - 1) / 2;
    index %= period;
    if (index < 0) index += period;
    return chips[index];
  }

  // Advances one sample and returns the step flag
  bool advance(bool& slewing) {
    const uint64_t next = (phase + rate) & ((1ull << 48) - 1);
    const bool carry = next < phase;
    phase = next;
    bool step = false;
    slewing = busy;
    if (carry) {
      ++free_half;
      if (slew_left > 0) {
        --slew_left;
        ++slewed_total;
        slewing = true;
      } else {
        ++prompt_half;
        step = true;
      }
    }
    if (busy && slew_left == 0) busy = false;
    return step;
  }

  uint8_t prompt() const { return chip(prompt_half); }
  // Prompt half-chip index in the period, as the code generator reports it
  uint32_t half_chip_index() const {
    const int64_t period_half = 2 * static_cast<int64_t>(chips.size());
    int64_t value = prompt_half % period_half;
    if (value < 0) value += period_half;
    return static_cast<uint32_t>(value);
  }
  uint8_t received() const { return chip(free_half - delay); }
};

struct StoredSample {
  int re;
  int im;
  uint8_t prompt;
  bool step;
  int64_t history;  // h(n)
};

struct Segment {
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  std::vector<uint32_t> energy;  // per hypothesis
  int state = 0;                 // 0 unknown, 1 used, 2 unused
  int reads = -1;                // -1 unknown, 0 load, 1 add
  bool aborted = false;          // in flight at a state change, so it may stop at any pass
};

struct Event {
  int segment;
  int pass;
  int pair;
  bool write;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context = std::make_unique<VerilatedContext>();
  std::unique_ptr<Vapd_tb_acq_smoke> dut;
  apd::Plusargs args;
  apd::Rng rng;
  CodeSource code;
  uint64_t cycle = 0;

  // stimulus
  double amplitude = 20.0;
  double sigma = 40.0;
  bool signal_on = true;
  int seg_len = 48;
  int input_shift = 4;
  int energy_shift = 0;

  // model
  std::vector<StoredSample> samples;
  std::vector<uint8_t> history;
  std::vector<Segment> segments;
  std::map<uint64_t, Event> events;
  std::vector<uint64_t> cells = std::vector<uint64_t>(kHypotheses, 0);
  uint64_t writes_checked = 0;
  size_t abort_samples = 0;
  bool in_reset = false;
  bool no_model = false;  // speed measurement of the engine alone
  uint64_t segments_used = 0;
  uint64_t floor_model = 0;
  bool training_expected = true;
  int centre = 0;
  int last_detect_index = -1;
  int last_verify_state = 0;

  // code generator stand-in handshake
  uint64_t slew_requests = 0;
  int64_t last_slew_count = -1;
  uint64_t verified_pulses = 0;
  std::vector<uint64_t> sample_cycles;  // cycle of every stored sample

  Bench(int argc, char** argv) : args(argc, argv), rng(args.integer("seed", 1), "acq_smoke") {
    context->commandArgs(argc, argv);
    dut = std::make_unique<Vapd_tb_acq_smoke>(context.get());
  }

  static unsigned field(const VlWide<4>& wide, int lsb, int width) {
    unsigned value = 0;
    for (int bit = 0; bit < width; ++bit) {
      const int index = lsb + bit;
      value |= ((wide[index / 32] >> (index % 32)) & 1u) << bit;
    }
    return value;
  }

  void configure() {
    dut->cfg_seg_len = seg_len;
    dut->cfg_dwell_len = args.integer("dwell_len", 8);
    dut->cfg_energy_shift = energy_shift;
    dut->cfg_input_shift = input_shift;
    dut->cfg_thresh_mult = args.integer("thresh_mult", 256000);
    dut->cfg_floor_shift = 3;
    dut->cfg_verify_a = 2;
    dut->cfg_verify_b = 3;
    dut->cfg_holdin_misses = 2;
    dut->cfg_bin_step = static_cast<uint64_t>(args.integer("bin_step", 375600810)) & ((1ull << 36) - 1);
    dut->cfg_bin_count = args.integer("bin_count", 1);
    dut->cfg_code_blocks = args.integer("code_blocks", 1);
    dut->cfg_holdin_shift = 4;
    dut->cfg_holdin_mult = 320;
    dut->ctrl_state = kStateIdle;
    dut->ctrl_entry = 0;
    dut->slew_busy = 0;
  }

  void reset() {
    configure();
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

  // MODEL OF ONE SEGMENT
  void close_segment() {
    if (no_model) return;
    Segment segment;
    segment.first_cycle = sample_cycles[sample_cycles.size() - seg_len];
    segment.last_cycle = cycle;
    segment.energy.assign(kHypotheses, 0);
    const size_t first = samples.size() - seg_len;
    for (int k = 0; k < kHypotheses; ++k) {
      int64_t sum_re = 0;
      int64_t sum_im = 0;
      for (size_t n = first; n < samples.size(); ++n) {
        const StoredSample& s = samples[n];
        const int64_t tap = s.history - 1 - k;
        const int bit = tap >= 0 ? history[tap] : 0;
        const int sign = bit ? -1 : 1;
        sum_re += sign * s.re;
        sum_im += sign * s.im;
      }
      sum_re = std::clamp<int64_t>(sum_re, -511, 511);
      sum_im = std::clamp<int64_t>(sum_im, -511, 511);
      const uint64_t power = sum_re * sum_re + sum_im * sum_im;
      const uint64_t half = energy_shift > 0 ? 1ull << (energy_shift - 1) : 0;
      segment.energy[k] = static_cast<uint32_t>((power + half) >> energy_shift);
    }
    const int index = static_cast<int>(segments.size());
    segments.push_back(std::move(segment));
    for (int s = 0; s < 16; ++s) {
      for (int p = 0; p < 8; ++p) {
        const uint64_t base = cycle + static_cast<uint64_t>(s + 1) * seg_len;
        events[base + 9 + 2 * p] = Event{index, s, p, false};
        events[base + 12 + 2 * p] = Event{index, s, p, true};
      }
    }
  }

  // CELL MONITOR
  void monitor() {
    const unsigned rd_en = dut->rf_rd_en;
    const unsigned wr_en = dut->rf_wr_en;
    auto found = events.find(cycle);
    if (found == events.end()) {
      if (rd_en || wr_en) {
        auto next = events.lower_bound(cycle);
        apd::Report::get().note("cycle %llu rd 0x%04x row %u wr 0x%04x row %u, next event at %llu",
                                static_cast<unsigned long long>(cycle), rd_en, field(dut->rf_rd_addr, 0, 7), wr_en,
                                field(dut->rf_wr_addr, 0, 7),
                                next == events.end() ? 0ull : static_cast<unsigned long long>(next->first));
      }
      CHECK(rd_en == 0 && wr_en == 0, "cycle %llu: register-file access outside the schedule",
            static_cast<unsigned long long>(cycle));
      return;
    }
    const Event event = found->second;
    events.erase(found);
    Segment& segment = segments[event.segment];
    const unsigned row = 8 * event.pass + event.pair;
    const unsigned mask = event.write ? wr_en : rd_en;
    if (mask != 0 && mask != 0xffff) {
      apd::Report::get().fail("cycle %llu: only some register files active (0x%04x)",
                              static_cast<unsigned long long>(cycle), mask);
      return;
    }
    if (event.write) {
      const int used = mask ? 1 : 2;
      if (segment.aborted) return;
      if (segment.state == 0) {
        segment.state = used;
        if (used == 1) ++segments_used;
      }
      CHECK(segment.state == used, "segment %d: writes stop or start inside the segment",
            event.segment);
      if (!mask) return;
      for (int g = 0; g < kGroups; ++g) {
        const unsigned address = field(dut->rf_wr_addr, g * 7, 7);
        CHECK(address == row, "rf %d: write row %u, expected %u", g, address, row);
        for (int lane = 0; lane < 2; ++lane) {
          const int k = 256 * g + 16 * (2 * event.pair + lane) + event.pass;
          const uint64_t low = dut->rf_wr_data[g * 2 + lane];
          const bool load = segment.reads == 0;
          const uint64_t energy = segment.energy[k];
          const uint64_t expected = load ? energy : std::min(cells[k] + energy, kCellMax);
          if (!CHECK(low == expected, "cell %d (segment %d, pass %d): got %llu, expected %llu", k,
                     event.segment, event.pass, static_cast<unsigned long long>(low),
                     static_cast<unsigned long long>(expected))) {
            return;
          }
          cells[k] = expected;
          ++writes_checked;
        }
      }
    } else {
      const int reads = mask ? 1 : 0;
      if (segment.aborted) return;
      if (event.pass == 0 && event.pair == 0) {
        segment.reads = reads;
      }
      CHECK(segment.reads == reads, "segment %d: reads in only part of the segment",
            event.segment);
      if (!mask) return;
      for (int g = 0; g < kGroups; ++g) {
        const unsigned address = field(dut->rf_rd_addr, g * 7, 7);
        CHECK(address == row, "rf %d: read row %u, expected %u", g, address, row);
      }
    }
  }

  // A state change voids the segments in flight, which may then stop at any pass
  void abort_in_flight() {
    for (auto& segment : segments) segment.aborted = true;
    abort_samples = samples.size();
  }

  // Forgets everything the engine loses in a reset
  void model_reset() {
    samples.clear();
    sample_cycles.clear();
    history.clear();
    segments.clear();
    events.clear();
    std::fill(cells.begin(), cells.end(), 0);
    floor_model = 0;
    training_expected = true;
    abort_samples = 0;
  }

  // Holds reset for some cycles while samples keep arriving
  void pulse_reset(int cycles) {
    dut->rst_n = 0;
    in_reset = true;
    model_reset();
    for (int i = 0; i < cycles; ++i) tick();
    dut->rst_n = 1;
    in_reset = false;
  }

  // One clock cycle: inputs, monitor, rising edge
  void tick() {
    const int slot = static_cast<int>(cycle % kSlot);
    dut->replica_valid = 0;
    dut->replica_slewing = 0;
    dut->replica_step = 0;
    dut->prompt_valid = 0;
    if (slot == kSlotPhase) {
      bool slewing = false;
      const bool step = code.advance(slewing);
      const int chip_sign = code.received() ? -1 : 1;
      const double signal = signal_on ? amplitude * chip_sign : 0.0;
      const int re = std::clamp(static_cast<int>(std::lround(signal + sigma * rng.normal())), -2048, 2047);
      const int im = std::clamp(static_cast<int>(std::lround(sigma * rng.normal())), -2048, 2047);
      dut->replica_valid = 1;
      dut->replica_re = re & 0xfff;
      dut->replica_im = im & 0xfff;
      dut->replica_prompt = code.prompt();
      dut->replica_step = step;
      dut->replica_slewing = slewing;
      dut->replica_phase = code.half_chip_index();
      if (!slewing && !in_reset) {
        if (step) history.push_back(code.prompt());
        samples.push_back(StoredSample{requantize(re, input_shift), requantize(im, input_shift),
                                       code.prompt(), step,
                                       static_cast<int64_t>(history.size())});
        sample_cycles.push_back(cycle);
        if (samples.size() % seg_len == 0) {
          close_segment();
          // The segment collecting at a state change is voided as well
          if (samples.size() - seg_len < abort_samples) segments.back().aborted = true;
        }
      }
    }
    if (slot == kSlotPhase + 5) {
      // Despread prompt: the received sample times the prompt chip
      const int chip_sign = (code.received() ^ code.prompt()) ? -1 : 1;
      const double signal = signal_on ? amplitude * chip_sign : 0.0;
      dut->prompt_valid = 1;
      dut->prompt_re = static_cast<int>(std::lround(signal + sigma * rng.normal()));
      dut->prompt_im = static_cast<int>(std::lround(sigma * rng.normal()));
    }
    // The code generator drops a slew in IDLE
    if (dut->ctrl_state == kStateIdle && code.busy) {
      code.busy = false;
      code.slew_left = 0;
    }
    if (dut->slew_busy && !code.busy) code.slew_end_cycle = cycle;
    dut->slew_busy = code.busy;
    dut->eval();
    verified_pulses += dut->verified;
    if (!in_reset && !no_model) monitor();

    // Slew handshake of the stand-in code generator
    if (dut->slew_valid && !code.busy) {
      CHECK(dut->slew_advance == 0, "slews are delays");
      ++slew_requests;
      last_slew_count = dut->slew_count;
      code.slew_left = dut->slew_count;
      code.busy = dut->slew_count != 0;
    }

    context->timeInc(1);
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();
    dut->ctrl_entry = 0;
    ++cycle;
  }

  void enter(int state) {
    dut->ctrl_state = state;
    dut->ctrl_entry = 1;
  }

  // DWELL MODEL CHECKS
  uint64_t threshold_for(uint64_t floor_value, uint64_t mult) const {
    return std::min<uint64_t>((floor_value * mult) >> 16, kCellMax);
  }

  // Verify window around the centre. Hypotheses k and k + 2P are the same code phase, so a
  // window that leaves the line continues 2P inside it when 2P is at most 4096.
  bool in_window(int k) const {
    const int period_half = 2 * static_cast<int>(code.chips.size());
    for (int offset = -2; offset <= 2; ++offset) {
      int candidate = centre + offset;
      if (candidate < 0 || candidate >= kHypotheses) {
        if (period_half > kHypotheses) continue;
        candidate += candidate < 0 ? period_half : -period_half;
      }
      if (candidate == k) return true;
    }
    return false;
  }

  // Checks the status of a dwell just decided against the model cells
  void check_dwell(bool verify) {
    uint64_t sum = 0;
    unsigned crossings = 0;
    const uint64_t threshold = dut->status_threshold;
    int best = -1;
    for (int g = 0; g < kGroups; ++g) {
      for (int s = 0; s < 16; ++s) {
        for (int m = 0; m < 16; ++m) {
          const int k = 256 * g + 16 * m + s;
          sum += cells[k];
          if (cells[k] > threshold) ++crossings;
          if (verify && !in_window(k)) continue;
          if (best < 0 || cells[k] > cells[best]) best = k;
        }
      }
    }
    const uint64_t mean = sum >> 12;
    const uint64_t expected_threshold = threshold_for(floor_model, dut->cfg_thresh_mult);
    CHECK_EQ(threshold, expected_threshold, "threshold");
    if (training_expected) {
      floor_model = mean;
    } else {
      const int64_t difference = static_cast<int64_t>(mean) - static_cast<int64_t>(floor_model);
      floor_model = static_cast<uint64_t>(static_cast<int64_t>(floor_model) +
                                          (difference >> dut->cfg_floor_shift));
    }
    CHECK_EQ(dut->status_noise_floor, floor_model, "noise floor");
    CHECK_EQ(dut->status_cross_count, crossings, "cross count");
    CHECK_EQ(dut->status_peak_index, static_cast<unsigned>(best), "peak index");
    CHECK_EQ(dut->status_peak_energy, cells[best], "peak energy");
    apd::Report::get().note("dwell %u: %s%s peak %d energy %llu floor %llu threshold %llu crossings %u",
                            dut->status_dwell_count, verify ? "verify" : "search",
                            training_expected ? " (training)" : "", best,
                            static_cast<unsigned long long>(cells[best]),
                            static_cast<unsigned long long>(floor_model),
                            static_cast<unsigned long long>(threshold), crossings);
    if (verify && !training_expected && cells[best] > threshold) centre = best;
    training_expected = false;
  }

  // Runs until the predicate holds; returns false on the watchdog
  template <typename Predicate>
  bool run_until(Predicate done, uint64_t limit, bool verify) {
    const uint64_t end = cycle + limit;
    unsigned dwells = dut->status_dwell_count;
    while (cycle < end) {
      tick();
      if (dut->status_dwell_count != dwells) {
        dwells = dut->status_dwell_count;
        if (!no_model) check_dwell(verify);
      }
      if (done()) return true;
    }
    return false;
  }
};

bool aliases(int64_t index, int64_t delay, int64_t period_half) {
  int64_t difference = (index - delay) % period_half;
  if (difference < 0) difference += period_half;
  return difference == 0;
}

int run_search_verify(Bench& bench) {
  const int64_t period_half = 2 * static_cast<int64_t>(bench.code.chips.size());
  const uint64_t dwell_cycles = static_cast<uint64_t>(bench.dut->cfg_dwell_len + 3) * bench.seg_len * kSlot;

  // The line fills while the supervisor idles
  bench.run_until([] { return false; }, kSlot * 64, false);
  bench.enter(kStateSearch);
  bool detected = false;
  const bool finished = bench.run_until(
      [&] {
        detected = detected || bench.dut->detect;
        return detected;
      },
      kFillCycles + 8 * dwell_cycles, false);
  CHECK(finished, "no detection within 8 dwells");
  const int peak = bench.dut->status_peak_index;
  CHECK(aliases(peak, bench.code.delay, period_half), "search peak %d is not the delay %lld", peak,
        static_cast<long long>(bench.code.delay));
  bench.centre = peak;

  // Verify, slew and the verified pulse
  bench.run_until([] { return false; }, 20, false);
  bench.enter(kStateVerify);
  bool verified = false;
  bool failed = false;
  bench.run_until(
      [&] {
        verified = verified || bench.dut->verified;
        failed = failed || bench.dut->verify_fail;
        return verified || failed;
      },
      6 * dwell_cycles + 4096ull * 16 * 4, true);
  CHECK(verified && !failed, "verify did not pass");
  CHECK(bench.slew_requests == 1, "one slew request, got %llu",
        static_cast<unsigned long long>(bench.slew_requests));
  CHECK(aliases(bench.code.slewed_total, bench.code.delay, period_half),
        "slewed %lld half-chips against a delay of %lld",
        static_cast<long long>(bench.code.slewed_total), static_cast<long long>(bench.code.delay));

  // Hold-in on the despread prompt, then signal loss
  bench.run_until([] { return false; }, 20, true);
  bench.enter(kStatePullin);
  const uint64_t holdin_cycles = static_cast<uint64_t>(bench.dut->cfg_dwell_len) * bench.seg_len * kSlot;
  bool dropped = false;
  bench.run_until([&] {
    dropped = dropped || !bench.dut->pn_lock;
    return false;
  }, 4 * holdin_cycles, true);
  CHECK(!dropped, "PN lock dropped while the signal was present");
  bench.signal_on = false;
  uint64_t start = bench.cycle;
  bench.run_until([&] { return !bench.dut->pn_lock; }, 6 * holdin_cycles, true);
  CHECK(!bench.dut->pn_lock, "PN lock held without a signal");
  const double dwells_to_drop = static_cast<double>(bench.cycle - start) / holdin_cycles;
  CHECK(dwells_to_drop > 1.0 && dwells_to_drop < 3.5, "PN lock dropped after %.2f hold-in dwells",
        dwells_to_drop);
  apd::Report::get().note("PN lock dropped %.2f hold-in dwells after the signal was removed",
                          dwells_to_drop);
  return 0;
}

int run_noise_search(Bench& bench) {
  const uint64_t dwell_cycles = static_cast<uint64_t>(bench.dut->cfg_dwell_len + 3) * bench.seg_len * kSlot;
  const int bins = bench.dut->cfg_bin_count;
  const int blocks = bench.dut->cfg_code_blocks;
  const int64_t step = static_cast<int64_t>(bench.dut->cfg_bin_step << 28) >> 28;
  bench.signal_on = false;
  bench.run_until([] { return false; }, kSlot * 64, false);
  bench.enter(kStateSearch);

  // Expected bin order 0, +step, -step, +2 step, ...
  std::vector<int64_t> order;
  for (int n = 0; n < bins; ++n) {
    const int64_t magnitude = (n + 1) / 2;
    order.push_back((n % 2 == 1) ? magnitude * step : -magnitude * step);
  }
  std::vector<int64_t> seen;
  int wraps = 0;
  int detects = 0;
  const uint64_t slew_cycles = 4096ull * 16 * 4;
  bench.run_until(
      [&] {
        const int64_t offset = static_cast<int64_t>(bench.dut->bin_offset << 28) >> 28;
        if (seen.empty() || seen.back() != offset) seen.push_back(offset);
        wraps += bench.dut->search_wrap;
        detects += bench.dut->detect;
        return wraps >= 1;
      },
      kFillCycles + static_cast<uint64_t>(bins * blocks + 2) * (dwell_cycles + slew_cycles), false);
  bench.run_until([] { return false; }, 8, false);
  CHECK(wraps == 1, "search wrapped %d times", wraps);
  CHECK(detects == 0, "%d detections on noise", detects);
  CHECK(seen.size() >= static_cast<size_t>(bins), "saw %zu bin offsets", seen.size());
  for (int n = 0; n < bins && n < static_cast<int>(seen.size()); ++n) {
    CHECK(seen[n] == (n == 0 ? 0 : order[n]), "bin %d offset %lld, expected %lld", n,
          static_cast<long long>(seen[n]), static_cast<long long>(order[n]));
  }
  const uint64_t expected_slews = blocks > 1 ? static_cast<uint64_t>(bins * blocks) : 0;
  CHECK(bench.slew_requests == expected_slews, "%llu block slews, expected %llu",
        static_cast<unsigned long long>(bench.slew_requests),
        static_cast<unsigned long long>(expected_slews));
  if (expected_slews) CHECK(bench.last_slew_count == 4096, "block slew of %lld", static_cast<long long>(bench.last_slew_count));
  // The training dwell repeats the first position, so one more dwell than positions
  CHECK(bench.dut->status_dwell_count == static_cast<unsigned>(bins * blocks + 1),
        "%u dwells for %d positions", bench.dut->status_dwell_count, bins * blocks);
  return 0;
}

// A detection whose signal is gone in verify: verify fails and search resumes at the next position
int run_verify_fail(Bench& bench) {
  const uint64_t dwell_cycles =
      static_cast<uint64_t>(bench.dut->cfg_dwell_len + 3) * bench.seg_len * kSlot;
  bench.run_until([] { return false; }, kSlot * 64, false);
  bench.enter(kStateSearch);
  bool detected = false;
  bench.run_until(
      [&] {
        detected = detected || bench.dut->detect;
        return detected;
      },
      kFillCycles + 8 * dwell_cycles, false);
  CHECK(detected, "no detection");
  bench.centre = bench.dut->status_peak_index;
  bench.signal_on = false;
  bench.run_until([] { return false; }, 20, false);
  bench.enter(kStateVerify);
  bool verified = false;
  bool failed = false;
  const unsigned dwells = bench.dut->status_dwell_count;
  bench.run_until(
      [&] {
        verified = verified || bench.dut->verified;
        failed = failed || bench.dut->verify_fail;
        return verified || failed;
      },
      4 * dwell_cycles, true);
  CHECK(failed && !verified, "verify did not fail");
  // Two misses out of three leave no way to reach two crossings
  CHECK(bench.dut->status_dwell_count - dwells == 2, "verify failed after %u dwells",
        bench.dut->status_dwell_count - dwells);
  CHECK(bench.slew_requests == 0, "no slew after a failed verify");
  bench.run_until([] { return false; }, 20, true);
  bench.enter(kStateSearch);
  bool wrapped = false;
  bench.run_until(
      [&] {
        wrapped = wrapped || bench.dut->search_wrap;
        return false;
      },
      8, false);
  CHECK(wrapped, "search did not resume past the only position");
  return 0;
}

// A state change in mid-dwell, then a full search again (IDLE makes it a training dwell)
int run_abort(Bench& bench) {
  const int64_t period_half = 2 * static_cast<int64_t>(bench.code.chips.size());
  const uint64_t dwell_cycles =
      static_cast<uint64_t>(bench.dut->cfg_dwell_len + 3) * bench.seg_len * kSlot;
  bench.run_until([] { return false; }, kSlot * 64, false);
  bench.enter(kStateSearch);
  bench.run_until([&] { return bench.dut->status_dwell_count == 1; }, kFillCycles + 2 * dwell_cycles,
                  false);
  bench.run_until([] { return false; }, dwell_cycles / 2, false);
  const unsigned dwells = bench.dut->status_dwell_count;
  bench.abort_in_flight();
  bench.enter(kStateIdle);
  bench.training_expected = true;
  bench.run_until([] { return false; }, dwell_cycles, false);
  CHECK(bench.dut->status_dwell_count == dwells, "a dwell was decided after the abort");
  bench.enter(kStateSearch);
  bool detected = false;
  bench.run_until(
      [&] {
        detected = detected || bench.dut->detect;
        return detected;
      },
      kFillCycles + 8 * dwell_cycles, false);
  CHECK(detected, "no detection after the abort");
  CHECK(aliases(bench.dut->status_peak_index, bench.code.delay, period_half),
        "peak %u after the abort", bench.dut->status_peak_index);
  return 0;
}

// Reset in mid-dwell with samples arriving, then a search from scratch
int run_reset(Bench& bench) {
  const int64_t period_half = 2 * static_cast<int64_t>(bench.code.chips.size());
  const uint64_t dwell_cycles =
      static_cast<uint64_t>(bench.dut->cfg_dwell_len + 3) * bench.seg_len * kSlot;
  bench.run_until([] { return false; }, kSlot * 64, false);
  bench.enter(kStateSearch);
  bench.run_until([&] { return bench.dut->status_dwell_count == 1; }, kFillCycles + 2 * dwell_cycles,
                  false);
  bench.run_until([] { return false; }, dwell_cycles / 2, false);

  // Release reset so that a sample arrives in the first cycle after it
  while (bench.cycle % kSlot != (kSlotPhase + kSlot - 3) % kSlot) bench.tick();
  bench.pulse_reset(3);
  CHECK(bench.dut->status_dwell_count == 0 && bench.dut->pn_lock == 0 &&
            bench.dut->slew_valid == 0 && bench.dut->detect == 0,
        "status and outputs cleared by the reset");
  bench.dut->ctrl_state = kStateSearch;
  bench.enter(kStateSearch);
  bool detected = false;
  bench.run_until(
      [&] {
        detected = detected || bench.dut->detect;
        return detected;
      },
      4096ull * 16 * 4 + 8 * dwell_cycles, false);
  CHECK(detected, "no detection after the reset");
  CHECK(aliases(bench.dut->status_peak_index, bench.code.delay, period_half),
        "peak %u after the reset", bench.dut->status_peak_index);
  return 0;
}

// A change of the dwell length in search makes the next dwell a training dwell
int run_training(Bench& bench) {
  const uint64_t dwell_cycles =
      static_cast<uint64_t>(bench.dut->cfg_dwell_len + 4) * bench.seg_len * kSlot;
  bench.signal_on = false;
  bench.run_until([] { return false; }, kSlot * 64, false);
  bench.enter(kStateSearch);
  bench.run_until([&] { return bench.dut->status_dwell_count == 3; }, kFillCycles + 5 * dwell_cycles,
                  false);
  const uint64_t floor_before = bench.floor_model;
  bench.dut->cfg_dwell_len = bench.dut->cfg_dwell_len + 1;
  bench.training_expected = true;
  bench.run_until([&] { return bench.dut->status_dwell_count == 4; }, 2 * dwell_cycles, false);
  CHECK(bench.dut->status_dwell_count == 4, "no dwell after the change");
  CHECK(!bench.training_expected, "training dwell checked");
  apd::Report::get().note("floor %llu before the change, %llu after the training dwell",
                          static_cast<unsigned long long>(floor_before),
                          static_cast<unsigned long long>(bench.floor_model));
  bench.run_until([&] { return bench.dut->status_dwell_count == 5; }, 2 * dwell_cycles, false);
  CHECK(bench.dut->status_dwell_count == 5, "search continues after the training dwell");
  return 0;
}

// Searches until a detection and returns its peak, or -1
int search_to_detection(Bench& bench) {
  const uint64_t dwell_cycles =
      static_cast<uint64_t>(bench.dut->cfg_dwell_len + 3) * bench.seg_len * kSlot;
  bool detected = false;
  bench.run_until(
      [&] {
        detected = detected || bench.dut->detect;
        return detected;
      },
      kFillCycles + 8 * dwell_cycles, false);
  if (!CHECK(detected, "no detection within 8 dwells")) return -1;
  return bench.dut->status_peak_index;
}

// Every used segment that ends after a cycle must start after the slew that was running then
void check_segments_after_slew(Bench& bench, uint64_t since) {
  int checked = 0;
  for (size_t index = 0; index < bench.segments.size(); ++index) {
    const Segment& segment = bench.segments[index];
    if (segment.state != 1 || segment.last_cycle <= since) continue;
    ++checked;
    CHECK(segment.first_cycle > bench.code.slew_end_cycle,
          "segment %zu starts at cycle %llu, before the slew ended at %llu", index,
          static_cast<unsigned long long>(segment.first_cycle),
          static_cast<unsigned long long>(bench.code.slew_end_cycle));
  }
  CHECK(checked > 0, "no used segment after the slew");
}

// A peak next to an edge of the line drifts across it between search and verify. Verify must
// follow it to the alias 2P half-chips inside the line and slew by that alias.
int run_verify_wrap(Bench& bench) {
  const int64_t period_half = 2 * static_cast<int64_t>(bench.code.chips.size());
  const uint64_t dwell_cycles =
      static_cast<uint64_t>(bench.dut->cfg_dwell_len + 3) * bench.seg_len * kSlot;
  bench.run_until([] { return false; }, kSlot * 64, false);
  bench.enter(kStateSearch);
  const int peak = search_to_detection(bench);
  if (peak < 0) return 1;
  CHECK(aliases(peak, bench.code.delay, period_half), "search peak %d is not the delay %lld", peak,
        static_cast<long long>(bench.code.delay));
  CHECK(peak <= 1 || peak >= kHypotheses - 2, "search peak %d is not next to an edge", peak);
  bench.centre = peak;

  // The received code moves across the edge before verify starts
  bench.code.delay += bench.args.integer("drift", 1);
  bench.run_until([] { return false; }, 20, false);
  bench.enter(kStateVerify);
  bool verified = false;
  bool failed = false;
  bench.run_until(
      [&] {
        verified = verified || bench.dut->verified;
        failed = failed || bench.dut->verify_fail;
        return verified || failed;
      },
      6 * dwell_cycles + 4096ull * 16 * 4, true);
  CHECK(verified && !failed, "verify did not pass");
  apd::Report::get().note("search peak %d, verify centre %d, slewed %lld half-chips", peak,
                          bench.centre, static_cast<long long>(bench.code.slewed_total));
  CHECK(aliases(bench.code.slewed_total, bench.code.delay, period_half),
        "slewed %lld half-chips against a delay of %lld",
        static_cast<long long>(bench.code.slewed_total), static_cast<long long>(bench.code.delay));
  return 0;
}

// IDLE in the middle of a block slew drops it. A search restart in the cycle in which the next
// block slew is accepted must wait for that slew and raise no second request.
int run_slew_state_change(Bench& bench) {
  const uint64_t dwell_cycles =
      static_cast<uint64_t>(bench.dut->cfg_dwell_len + 3) * bench.seg_len * kSlot;
  const uint64_t slew_cycles = 4096ull * 16 * 4;
  bench.signal_on = false;
  bench.run_until([] { return false; }, kSlot * 64, false);
  bench.enter(kStateSearch);

  // IDLE while slewing
  bench.run_until([&] { return bench.code.busy; }, kFillCycles + 4 * dwell_cycles, false);
  if (!CHECK(bench.code.busy, "no block slew started")) return 1;
  bench.run_until([] { return false; }, 1000, false);
  uint64_t requests = bench.slew_requests;
  bench.abort_in_flight();
  bench.enter(kStateIdle);
  bench.training_expected = true;
  bench.run_until([] { return false; }, 2000, false);
  CHECK(!bench.code.busy && bench.slew_requests == requests && !bench.dut->slew_valid,
        "a slew request in IDLE");

  // Search restart in the cycle of an acceptance
  bench.enter(kStateSearch);
  bench.run_until([&] { return bench.dut->slew_valid && !bench.code.busy; },
                  kFillCycles + 4 * dwell_cycles, false);
  if (!CHECK(bench.dut->slew_valid, "no block slew after the return from IDLE")) return 1;
  requests = bench.slew_requests;
  bench.abort_in_flight();
  bench.enter(kStateSearch);
  bench.run_until([] { return true; }, 1, false);
  const uint64_t race_cycle = bench.cycle;
  CHECK(bench.slew_requests == requests + 1 && bench.code.busy,
        "the slew was not accepted with the restart");
  bench.run_until([&] { return !bench.code.busy; }, slew_cycles, false);
  CHECK(bench.slew_requests == requests + 1, "a second request while the first slew ran");
  const unsigned dwells = bench.dut->status_dwell_count;
  bench.run_until([&] { return bench.dut->status_dwell_count != dwells; }, 2 * dwell_cycles,
                  false);
  CHECK(bench.dut->status_dwell_count == dwells + 1, "no dwell after the slew");
  check_segments_after_slew(bench, race_cycle);
  CHECK(bench.dut->detect == 0 && bench.dut->status_detect_count == 0, "detection on noise");
  return 0;
}

// The supervisor leaves verify while the final slew runs (or in the cycle it is accepted). The
// engine must not report verified, and the new search must dwell only after the slew.
int run_verify_slew_abort(Bench& bench) {
  const int64_t period_half = 2 * static_cast<int64_t>(bench.code.chips.size());
  const uint64_t dwell_cycles =
      static_cast<uint64_t>(bench.dut->cfg_dwell_len + 3) * bench.seg_len * kSlot;
  const bool race = bench.args.has("race");
  bench.run_until([] { return false; }, kSlot * 64, false);
  bench.enter(kStateSearch);
  const int peak = search_to_detection(bench);
  if (peak < 0) return 1;
  bench.centre = peak;
  bench.run_until([] { return false; }, 20, false);
  bench.enter(kStateVerify);

  // Up to the acceptance, then into the slew unless the switch races it
  bench.run_until(
      [&] { return (bench.dut->slew_valid && !bench.code.busy) || bench.dut->verify_fail; },
      6 * dwell_cycles, true);
  if (!CHECK(bench.dut->slew_valid && !bench.code.busy, "verify did not request its slew")) return 1;
  if (!race) {
    bench.run_until([] { return false; }, 300, true);
    CHECK(bench.code.busy, "the slew ended too early for the test");
  }
  const uint64_t switch_cycle = bench.cycle;
  bench.abort_in_flight();
  bench.enter(kStateSearch);
  bench.run_until([&] { return !bench.code.busy; }, 4096ull * 16 * 4, false);
  CHECK(bench.slew_requests == 1, "%llu slew requests", static_cast<unsigned long long>(bench.slew_requests));
  CHECK(bench.verified_pulses == 0, "verified reported after the supervisor left verify");

  // The code now sits at the delay less the slew
  const int again = search_to_detection(bench);
  if (again < 0) return 1;
  CHECK(aliases(again, bench.code.delay - bench.code.slewed_total, period_half),
        "search peak %d after a slew of %lld against a delay of %lld", again,
        static_cast<long long>(bench.code.slewed_total), static_cast<long long>(bench.code.delay));
  check_segments_after_slew(bench, switch_cycle);
  CHECK(bench.verified_pulses == 0, "verified reported after the supervisor left verify");
  return 0;
}

// Search on noise with one segment per dwell and a threshold that no cell reaches, until the
// dwell count saturates. Later dwells still finish (their peaks move) and the count stays at 65535.
int run_dwell_count(Bench& bench) {
  bench.signal_on = false;
  bench.run_until([] { return false; }, kSlot * 64, false);
  bench.enter(kStateSearch);
  const uint64_t dwell_cycles = 3ull * bench.seg_len * kSlot + 100;
  bool stray = false;
  const bool saturated = bench.run_until(
      [&] {
        stray = stray || bench.dut->detect || bench.dut->slew_valid;
        return bench.dut->status_dwell_count == 0xffff;
      },
      kFillCycles + 65600ull * dwell_cycles, false);
  CHECK(saturated, "dwell count %u after the watchdog", bench.dut->status_dwell_count);
  CHECK(!stray, "a detection or slew request during the noise search");

  int moves = 0;
  unsigned index = bench.dut->status_peak_index;
  unsigned energy = bench.dut->status_peak_energy;
  bench.run_until(
      [&] {
        if (bench.dut->status_peak_index != index || bench.dut->status_peak_energy != energy) {
          index = bench.dut->status_peak_index;
          energy = bench.dut->status_peak_energy;
          ++moves;
        }
        return moves >= 8;
      },
      10 * dwell_cycles, false);
  CHECK(moves >= 8, "only %d dwells seen after the saturation", moves);
  CHECK_EQ(bench.dut->status_dwell_count, 0xffffu, "dwell count after eight more dwells");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  const std::string test = bench.args.text("test", "search_verify");
  bench.seg_len = static_cast<int>(bench.args.integer("seg_len", 48));
  bench.amplitude = bench.args.number("amplitude", 30.0);
  const int period = static_cast<int>(bench.args.integer("period", 1023));
  apd::Rng chips_rng(bench.args.integer("seed", 1), "chips");
  bench.code.chips.resize(period);
  for (auto& chip : bench.code.chips) chip = static_cast<uint8_t>(chips_rng.next() & 1);
  bench.code.rate = static_cast<uint64_t>(2.0 * 3.08e6 / (1e9 / 3.0 / 16.0) * std::ldexp(1.0, 48));
  bench.code.delay = bench.args.integer("delay", 1500);
  bench.no_model = bench.args.has("no_model");
  bench.reset();

  apd::SpeedMeter meter;
  if (test == "search_verify") {
    run_search_verify(bench);
  } else if (test == "noise_search") {
    run_noise_search(bench);
  } else if (test == "verify_fail") {
    run_verify_fail(bench);
  } else if (test == "abort") {
    run_abort(bench);
  } else if (test == "reset") {
    run_reset(bench);
  } else if (test == "training") {
    run_training(bench);
  } else if (test == "verify_wrap") {
    run_verify_wrap(bench);
  } else if (test == "slew_state_change") {
    run_slew_state_change(bench);
  } else if (test == "verify_slew_abort") {
    run_verify_slew_abort(bench);
  } else if (test == "dwell_count") {
    run_dwell_count(bench);
  } else if (test == "speed") {
    // Back-to-back used segments, the heaviest load of the engine
    bench.signal_on = false;
    if (!bench.args.has("idle")) bench.enter(kStateSearch);
    bench.run_until([] { return false; }, bench.args.integer("cycles", 2000000), false);
    CHECK(bench.args.has("idle") || bench.dut->status_dwell_count > 0, "dwells completed");
  } else {
    apd::Report::get().fail("unknown test %s", test.c_str());
  }
  if (!bench.no_model) CHECK(bench.writes_checked > 0, "no cell write was checked");
  CHECK(bench.events.empty() || bench.events.begin()->first >= bench.cycle,
        "scheduled register-file accesses left unseen");
  apd::Report::get().note("cells checked %llu, used segments %llu, cycles %llu, %.0f cycles/s",
                          static_cast<unsigned long long>(bench.writes_checked),
                          static_cast<unsigned long long>(bench.segments_used),
                          static_cast<unsigned long long>(bench.cycle), meter.rate(bench.cycle));
  bench.dut->final();
  return apd::Report::get().finish();
}
