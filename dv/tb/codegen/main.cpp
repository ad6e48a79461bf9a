#include <cmath>
#include <cstdio>
#include <algorithm>
#include <set>
#include <vector>

#include "Vapd_tb_codegen.h"
#include "bench.h"
#include "code_reference.h"
#include "codegen_model.h"
#include "fixed_point.h"
#include "random_source.h"

using namespace apd;

namespace {

constexpr int kIdle = 0, kPnSearch = 2;
constexpr double kBasebandRate = 1e9 / 48.0;

uint64_t rate_word(double chips_per_second) {
  return static_cast<uint64_t>(std::llround(2.0 * chips_per_second / kBasebandRate * 281474976710656.0));
}

// Reference chips from the recurrence form of the Fibonacci register
std::vector<int> reference_code(const CodegenConfig &config) {
  auto recurrence = [](uint32_t taps, uint32_t init, uint32_t stages) {
    uint32_t feedback = 0, window = 0;
    for (uint32_t k = 1; k <= stages; ++k)
      if ((taps >> (k - 1)) & 1) feedback |= 1u << (stages - k);
    for (uint32_t i = 0; i < stages; ++i) window |= ((init >> (stages - 1 - i)) & 1) << i;
    return RecurrenceSequence(static_cast<int>(stages), feedback, window);
  };
  RecurrenceSequence first = recurrence(config.lfsr1_taps, config.lfsr1_init, config.lfsr1_len + 1);
  RecurrenceSequence second = recurrence(config.lfsr2_taps, config.lfsr2_init, config.lfsr2_len + 1);
  std::vector<int> chips(config.period);
  for (uint32_t j = 0; j < config.period; ++j) {
    chips[j] = first.output() ^ (config.gold ? second.output() : 0);
    first.step();
    second.step();
  }
  return chips;
}

// Maximal length and Gold cross-correlation of the LFSR definition, checked without the design
bool check_code_family(const CodegenConfig &config) {
  bool ok = true;
  for (int which = 0; which < 2; ++which) {
    CodegenConfig single = config;
    single.gold = false;
    if (which == 1) {
      single.lfsr1_taps = config.lfsr2_taps;
      single.lfsr1_init = config.lfsr2_init;
      single.lfsr1_len = config.lfsr2_len;
    }
    const uint32_t length = (1u << (single.lfsr1_len + 1)) - 1;
    single.period = 2 * length;
    const auto chips = lfsr_code(single);
    bool repeats = true, shorter = false;
    for (uint32_t j = 0; j < length; ++j) repeats &= chips[j] == chips[j + length];
    for (uint32_t d = 1; d < length && !shorter; ++d)
      if (length % d == 0) {
        bool same = true;
        for (uint32_t j = 0; j < length && same; ++j) same = chips[j] == chips[(j + d) % length];
        shorter = same;
      }
    std::printf("LFSR %d: %u stages, period %u %s\n", which + 1, single.lfsr1_len + 1, length,
                repeats && !shorter ? "maximal" : "NOT MAXIMAL");
    ok &= repeats && !shorter;
  }
  if (config.gold && config.lfsr1_len == config.lfsr2_len) {
    CodegenConfig single = config;
    single.gold = false;
    const uint32_t length = (1u << (config.lfsr1_len + 1)) - 1;
    single.period = length;
    const auto first = lfsr_code(single);
    single.lfsr1_taps = config.lfsr2_taps;
    single.lfsr1_init = config.lfsr2_init;
    const auto second = lfsr_code(single);
    std::vector<int> a(first.begin(), first.end()), b(second.begin(), second.end());
    std::set<int64_t> values;
    for (uint32_t lag = 0; lag < length; ++lag) values.insert(periodic_correlation(a, b, lag));
    const int64_t t = 1 + (int64_t(1) << ((config.lfsr1_len + 1 + 2) / 2));
    const std::set<int64_t> expected = {-1, -t, t - 2};
    std::printf("Gold pair cross-correlation values:");
    for (int64_t v : values) std::printf(" %lld", (long long)v);
    std::printf(" (three-valued set -1, %lld, %lld expected)\n", (long long)-t, (long long)(t - 2));
    ok &= values == expected;
  }
  return ok;
}

struct SlewPlan {
  uint64_t count = 0;
  int mode = 0;  // 0 delay, 1 advance, 2 mixed
  uint32_t max_count = 4096;
};

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  CaseFile cases = load_case(context);

  // CASE SETTINGS
  CodegenConfig config;
  config.chip_rate = cases.has("chip_rate") ? cases.unsigned_integer("chip_rate")
                                            : rate_word(cases.real("chips_per_second", 3.08e6));
  config.lfsr1_taps = static_cast<uint32_t>(cases.unsigned_integer("lfsr1_taps", 0x204));
  config.lfsr1_init = static_cast<uint32_t>(cases.unsigned_integer("lfsr1_init", 0x3ff));
  config.lfsr1_len = static_cast<uint32_t>(cases.unsigned_integer("lfsr1_stages", 10) - 1);
  config.lfsr2_taps = static_cast<uint32_t>(cases.unsigned_integer("lfsr2_taps", 0x3a6));
  config.lfsr2_init = static_cast<uint32_t>(cases.unsigned_integer("lfsr2_init", 0x3ff));
  config.lfsr2_len = static_cast<uint32_t>(cases.unsigned_integer("lfsr2_stages", 10) - 1);
  config.gold = cases.integer("gold", 1) != 0;
  config.period = static_cast<uint32_t>(cases.unsigned_integer("period", 1023));

  const uint64_t seed = cases.unsigned_integer("seed", 1);
  const uint64_t cycles = cases.unsigned_integer("cycles", 200000);
  const uint64_t idle_cycles = cases.unsigned_integer("idle_cycles", 400);
  const int state = static_cast<int>(cases.integer("state", 2));
  const int64_t offset_range = cases.integer("offset_range", 0);
  const double offset_change = cases.real("offset_change", 0.0);
  const int64_t offset_bias = cases.integer("offset_bias", 0);
  const uint64_t idle_pulses = cases.unsigned_integer("idle_pulses", 0);
  const uint64_t idle_pulse_max = cases.unsigned_integer("idle_pulse_max", 100);
  const uint64_t coast_pulses = cases.unsigned_integer("coast_pulses", 0);
  // Locks held outside every coast, except in short random drops
  const bool locks_held = cases.integer("locks_held", 0) != 0;
  const uint64_t hold_drops = cases.unsigned_integer("hold_drops", 0);
  const uint64_t reset_at = cases.unsigned_integer("reset_at", 0);  // reset in mid-run, 0 for none
  const uint64_t reset_cycles = cases.unsigned_integer("reset_cycles", 5);
  const bool count_check = cases.integer("count_check", 0) != 0;
  const bool family_check = cases.integer("family_check", 0) != 0;
  SlewPlan slews;
  slews.count = cases.unsigned_integer("slews", 0);
  slews.mode = static_cast<int>(cases.integer("slew_mode", 0));
  slews.max_count = static_cast<uint32_t>(cases.unsigned_integer("slew_max", 4096));
  RandomSource random(seed);

  const double chips_per_second = config.chip_rate / 281474976710656.0 * kBasebandRate / 2.0;
  std::printf("case %s seed %llu cycles %llu chip_rate 0x%012llx (%.6f chip/s) period %u gold %d\n",
              cases.path().c_str(), (unsigned long long)seed, (unsigned long long)cycles,
              (unsigned long long)config.chip_rate, chips_per_second, config.period, config.gold);

  // CODE DEFINITION AGAINST THE REFERENCE
  CodegenModel model(config);
  // The unit takes out-of-range lengths and periods at the nearest legal value
  const CodegenConfig taken = effective_config(config);
  const std::vector<int> reference = reference_code(taken);
  for (uint32_t j = 0; j < taken.period; ++j)
    if (reference[j] != model.code()[j]) finish_fail("model code differs from the reference at chip %u", j);
  if (family_check && !check_code_family(config)) finish_fail("code family check");
  auto reference_chip = [&](int64_t half_chip) {
    const int64_t span = 2 * static_cast<int64_t>(taken.period);
    return reference[((half_chip % span + span) % span) / 2];
  };

  // EVENTS
  std::vector<uint64_t> idle_starts;
  for (uint64_t n = 0; n < idle_pulses; ++n) idle_starts.push_back(random.range(idle_cycles + 2000, cycles - 2000));
  std::vector<uint64_t> coast_starts;
  for (uint64_t n = 0; n < coast_pulses; ++n) coast_starts.push_back(random.range(idle_cycles + 1000, cycles - 1000));
  uint64_t coast_until = 0, coast_samples = 0;
  std::vector<uint64_t> drop_starts;
  for (uint64_t n = 0; n < hold_drops; ++n) drop_starts.push_back(random.range(idle_cycles + 1000, cycles - 1000));
  uint64_t drop_until = 0, coast_rate_checks = 0, coast_rate_nonzero = 0;
  std::vector<uint64_t> slew_times;
  for (uint64_t n = 0; n < slews.count; ++n) slew_times.push_back(random.range(idle_cycles + 500, cycles - 1000));

  Bench<Vapd_tb_codegen> bench(context, cycles + reset_cycles + 100);
  Scoreboard board(std::atoi(plusarg(context, "report", "10").c_str()));
  const uint32_t slot_phase = static_cast<uint32_t>(random.below(16));
  const uint64_t trace = std::strtoull(plusarg(context, "trace", "0").c_str(), nullptr, 0);

  CodegenInputs in;
  auto drive = [&](const CodegenInputs &inputs) {
    bench->bb_valid = inputs.valid;
    bench->bb_re = static_cast<uint16_t>(inputs.re) & 0xfff;
    bench->bb_im = static_cast<uint16_t>(inputs.im) & 0xfff;
    bench->cfg_chip_rate = config.chip_rate;
    bench->cfg_lfsr1_taps = config.lfsr1_taps;
    bench->cfg_lfsr1_init = config.lfsr1_init;
    bench->cfg_lfsr1_len = config.lfsr1_len;
    bench->cfg_lfsr2_taps = config.lfsr2_taps;
    bench->cfg_lfsr2_init = config.lfsr2_init;
    bench->cfg_lfsr2_len = config.lfsr2_len;
    bench->cfg_gold = config.gold;
    bench->cfg_period = config.period;
    bench->ctrl_state = inputs.idle ? kIdle : state;
    bench->ctrl_entry = 0;
    bench->ctrl_dttl_restart = 0;
    bench->ctrl_fast_reacq = inputs.coast;
    bench->ctrl_locks_held = inputs.locks_held;
    bench->reacq_coast = inputs.coast;
    bench->rate_bin = static_cast<uint64_t>(inputs.bin) & unsigned_max(36);
    bench->rate_loop = static_cast<uint64_t>(inputs.loop) & unsigned_max(36);
    bench->rate_aid = static_cast<uint64_t>(inputs.aid) & unsigned_max(36);
    bench->slew_valid = inputs.slew_valid;
    bench->slew_advance = inputs.slew_advance;
    bench->slew_count = inputs.slew_count;
  };
  drive(in);
  bench.reset();

  // RESET AFTER AN ADVANCE SLEW
  // Episode k resets the unit k cycles after an advance slew is accepted. The requester then asks
  // for a short advance in the first cycle after the reset, and the samples arrive at a slot that
  // moves by one cycle per episode, so every arrival offset in the first 16 cycles is seen.
  const uint64_t reset_sweep = cases.unsigned_integer("reset_sweep", 0);
  if (reset_sweep) {
    const uint64_t lead_cycles = cases.unsigned_integer("lead_cycles", 300);
    const uint64_t after_cycles = cases.unsigned_integer("after_cycles", 400);
    const uint32_t before_count = static_cast<uint32_t>(cases.unsigned_integer("before_count", 40));
    uint64_t compared = 0, early_samples = 0, odd_early_samples = 0, shaped_checks = 0, cycle = 0;
    auto step = [&](uint64_t since_reset) {
      drive(in);
      bench.tick();
      model.edge(in);
      const bool accepted = in.slew_valid && !bench->slew_busy && !in.idle;
      board.check(bench->slew_busy == model.busy(), "cycle %llu (%llu after reset) busy %d expected %d",
                  (unsigned long long)cycle, (unsigned long long)since_reset, bench->slew_busy, model.busy());
      const Replica &expect = model.replica();
      board.check(bench->rep_valid == expect.valid, "cycle %llu replica valid %d expected %d", (unsigned long long)cycle,
                  bench->rep_valid, expect.valid);
      if (bench->rep_valid && expect.valid) {
        ++compared;
        const uint32_t phase = bench->rep_phase;
        const int32_t shaped = static_cast<int32_t>(signed_bits_of(bench->rep_shaped, 0, 8));
        board.check(phase == expect.phase, "cycle %llu (%llu after reset) phase %u expected %u",
                    (unsigned long long)cycle, (unsigned long long)since_reset, phase, expect.phase);
        board.check(bench->rep_early == expect.early && bench->rep_prompt == expect.prompt &&
                        bench->rep_late == expect.late && bench->rep_step == expect.step &&
                        bench->rep_slewing == expect.slewing && bench->rep_epoch == expect.epoch,
                    "cycle %llu chips or flags differ from the model", (unsigned long long)cycle);
        board.check(shaped == expect.shaped, "cycle %llu (%llu after reset) phase %u shaped %d expected %d",
                    (unsigned long long)cycle, (unsigned long long)since_reset, phase, shaped, expect.shaped);
        // The shaped value must also fit the phase the design reports, whatever the slew timing
        const int32_t at_phase = model.shaped_at(phase, expect.nco_phase);
        board.check(shaped == at_phase, "cycle %llu (%llu after reset) phase %u shaped %d, %d at that phase",
                    (unsigned long long)cycle, (unsigned long long)since_reset, phase, shaped, at_phase);
        ++shaped_checks;
        if (since_reset < 18) {
          ++early_samples;
          if (phase % 2) ++odd_early_samples;
        }
      }
      if (accepted) in.slew_valid = false;
      ++cycle;
    };

    uint64_t slot = 3;
    for (uint64_t episode = 0; episode < reset_sweep; ++episode) {
      const uint64_t offset = episode % 16;
      const uint32_t after_count = static_cast<uint32_t>(1 + 2 * (episode % 3));
      in = CodegenInputs();
      in.idle = false;

      // Run into the code, then one advance slew
      for (uint64_t n = 0; n < lead_cycles; ++n) {
        in.valid = (cycle % 16) == slot;
        if (in.valid) {
          in.re = static_cast<int32_t>(random.range(-2048, 2047));
          in.im = static_cast<int32_t>(random.range(-2048, 2047));
        }
        if (n == lead_cycles / 2) {
          in.slew_valid = true;
          in.slew_advance = true;
          in.slew_count = before_count;
        }
        step(1000);
      }
      uint64_t since_accept = 0;
      while (in.slew_valid || since_accept < offset) {
        in.valid = (cycle % 16) == slot;
        const bool was_requesting = in.slew_valid;
        step(1000);
        if (!was_requesting) ++since_accept;
        if (cycle > lead_cycles * 4 + episode * 10000) finish_fail("episode %llu: slew not accepted", (unsigned long long)episode);
      }

      // Reset, then a short advance from the first cycle after it
      bench->rst_n = 0;
      for (uint64_t n = 0; n < reset_cycles; ++n) {
        bench.tick();
        ++cycle;
        board.check(!bench->slew_busy && !bench->rep_valid, "episode %llu reset cycle %llu: busy %d replica valid %d",
                    (unsigned long long)episode, (unsigned long long)n, bench->slew_busy, bench->rep_valid);
      }
      bench->rst_n = 1;
      model = CodegenModel(config);
      in.slew_valid = true;
      in.slew_advance = true;
      in.slew_count = after_count;
      slot = (episode * 5 + 3) % 16;
      const uint64_t first_slot = (slot + 16 - cycle % 16) % 16;
      for (uint64_t n = 0; n < after_cycles; ++n) {
        in.valid = (cycle % 16) == slot;
        if (in.valid) {
          in.re = static_cast<int32_t>(random.range(-2048, 2047));
          in.im = static_cast<int32_t>(random.range(-2048, 2047));
        }
        step(n);
      }
      std::printf("episode %2llu: reset %2llu cycles after an advance of %u, advance of %u after it, first sample "
                  "%2llu cycles after it\n",
                  (unsigned long long)episode, (unsigned long long)offset, before_count, after_count,
                  (unsigned long long)first_slot);
    }

    std::printf("compared %llu replica samples, %llu shaped checks, %llu samples within 18 cycles of a reset (%llu at "
                "an odd half-chip)\n",
                (unsigned long long)compared, (unsigned long long)shaped_checks, (unsigned long long)early_samples,
                (unsigned long long)odd_early_samples);
    std::printf("checks %llu, mismatches %llu\n", (unsigned long long)board.compared(),
                (unsigned long long)board.mismatches());
    if (board.mismatches()) finish_fail("%llu mismatches", (unsigned long long)board.mismatches());
    if (compared == 0 || odd_early_samples == 0) finish_fail("no sample at an odd half-chip after a reset");
    std::printf("PASS\n");
    return 0;
  }

  // Independent accounting of the position
  uint64_t nco_phase = 0;
  bool nco_carry = false;
  int64_t expected_shift = 0;  // advances minus completed delays
  uint64_t carries = 0, pending_count = 0;
  bool pending_advance = false, busy_before = false;
  uint64_t last_idle_cycle = 0, last_accounted = 0;
  uint64_t replicas = 0, idle_replicas = 0, slewing_replicas = 0, steps_seen = 0, epochs = 0, position_checks = 0;
  uint64_t run_samples = 0, run_steps = 0, chip_changes = 0;
  uint32_t last_chip = 1;
  uint64_t idle_until = 0, since_replica = 100;
  size_t next_slew = 0;
  std::sort(slew_times.begin(), slew_times.end());

  // The reset ends just before a sample slot, so a sample arrives in the first cycle after it
  const uint64_t reset_cycle = reset_at ? reset_at - reset_at % 16 + slot_phase : 0;
  uint64_t reset_checks = 0;

  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    // RESET IN MID-RUN
    if (reset_at && cycle == reset_cycle) {
      bench->rst_n = 0;
      for (uint64_t n = 0; n < reset_cycles; ++n) {
        bench.tick();
        ++reset_checks;
        board.check(!bench->slew_busy && !bench->rep_valid, "reset cycle %llu: busy %d replica valid %d",
                    (unsigned long long)n, bench->slew_busy, bench->rep_valid);
      }
      bench->rst_n = 1;
      model = CodegenModel(config);
      in.slew_valid = false;
      pending_count = 0;
      busy_before = false;
      last_idle_cycle = cycle;
      since_replica = 100;
    }

    // STIMULUS
    if (cycle > 0 && in.idle) last_idle_cycle = cycle - 1;
    for (uint64_t at : idle_starts)
      if (at == cycle) idle_until = cycle + random.range(1, idle_pulse_max);
    in.idle = cycle < idle_cycles || cycle < idle_until;
    for (uint64_t at : coast_starts)
      if (at == cycle) coast_until = cycle + random.range(16, 3000);
    in.coast = !in.idle && cycle < coast_until;
    for (uint64_t at : drop_starts)
      if (at == cycle) drop_until = cycle + random.range(1, 400);
    in.locks_held = locks_held && !in.coast && cycle >= drop_until;
    in.search = state == kPnSearch;
    in.valid = (cycle % 16) == slot_phase;
    if (in.valid && in.coast) ++coast_samples;
    if (in.valid) {
      in.re = static_cast<int32_t>(random.range(-2048, 2047));
      in.im = static_cast<int32_t>(random.range(-2048, 2047));
      if (offset_range && random.uniform() < offset_change) {
        in.bin = offset_bias + random.range(-offset_range, offset_range);
        in.loop = random.range(-offset_range, offset_range);
        in.aid = random.range(-offset_range, offset_range);
      }
    }
    if (!in.slew_valid && next_slew < slew_times.size() && cycle >= slew_times[next_slew] && !in.idle) {
      in.slew_valid = true;
      in.slew_advance = slews.mode == 1 || (slews.mode == 2 && random.bit());
      in.slew_count = random.below(8) == 0 ? 0 : static_cast<uint32_t>(random.range(1, slews.max_count));
      ++next_slew;
    }
    const bool accepted = in.slew_valid && !bench->slew_busy && !in.idle;

    drive(in);
    bench.tick();
    model.edge(in);
    if (cycle < trace)
      std::printf("cycle %llu idle %d bb_valid %d offset %lld -> rep_valid %d phase %u busy %d status %lld | model "
                  "valid %d phase %u\n",
                  (unsigned long long)cycle, in.idle, in.valid, (long long)(in.bin + in.loop + in.aid), bench->rep_valid,
                  bench->rep_phase, bench->slew_busy, (long long)signed_bits_of(bench->status_rate_offset, 0, 36),
                  model.replica().valid, model.replica().phase);

    if (in.idle) pending_count = 0;
    if (accepted) {
      in.slew_valid = false;
      if (in.slew_count) {
        pending_count = in.slew_count;
        pending_advance = in.slew_advance;
      }
    }
    // A completed slew moves the expected position by its count
    const bool busy_now = bench->slew_busy;
    const bool busy_during = busy_before;  // busy in the cycle before the one just observed
    if (busy_before && !busy_now && pending_count) {
      expected_shift += pending_advance ? static_cast<int64_t>(pending_count) : -static_cast<int64_t>(pending_count);
      pending_count = 0;
    }
    busy_before = busy_now;

    // COMPARE
    const int64_t coast_rate = signed_bits_of(bench->coast_rate, 0, 36);
    board.check(coast_rate == model.coast_rate(), "cycle %llu coast rate %lld expected %lld", (unsigned long long)cycle,
                (long long)coast_rate, (long long)model.coast_rate());
    ++coast_rate_checks;
    if (coast_rate != 0) ++coast_rate_nonzero;
    board.check(bench->slew_busy == model.busy(), "cycle %llu busy %d expected %d", (unsigned long long)cycle,
                bench->slew_busy, model.busy());
    const Replica &expect = model.replica();
    board.check(bench->rep_valid == expect.valid, "cycle %llu replica valid %d expected %d",
                (unsigned long long)cycle, bench->rep_valid, expect.valid);
    ++since_replica;
    if (since_replica == 8) {
      board.check(bench->status_code_chip == model.status_code_chip(), "cycle %llu status chip %u expected %u",
                  (unsigned long long)cycle, bench->status_code_chip, model.status_code_chip());
      const int64_t offset = model.status_rate_offset();
      const int64_t saturated = saturate_signed(offset, 36);
      board.check(signed_bits_of(bench->status_rate_offset, 0, 36) == saturated,
                  "cycle %llu status rate offset %lld expected %lld", (unsigned long long)cycle,
                  (long long)signed_bits_of(bench->status_rate_offset, 0, 36), (long long)saturated);
    }
    if (!bench->rep_valid || !expect.valid) continue;
    since_replica = 0;
    ++replicas;

    const uint32_t phase = bench->rep_phase;
    const int32_t re = static_cast<int32_t>(signed_bits_of(bench->rep_re, 0, 12));
    const int32_t im = static_cast<int32_t>(signed_bits_of(bench->rep_im, 0, 12));
    const int32_t shaped = static_cast<int32_t>(signed_bits_of(bench->rep_shaped, 0, 8));
    board.check(re == expect.re && im == expect.im, "replica %llu sample %d%+dj expected %d%+dj",
                (unsigned long long)replicas, re, im, expect.re, expect.im);
    board.check(phase == expect.phase, "replica %llu phase %u expected %u", (unsigned long long)replicas, phase,
                expect.phase);
    board.check(bench->rep_early == expect.early && bench->rep_prompt == expect.prompt && bench->rep_late == expect.late,
                "replica %llu chips E/P/L %d%d%d expected %d%d%d", (unsigned long long)replicas, bench->rep_early,
                bench->rep_prompt, bench->rep_late, expect.early, expect.prompt, expect.late);
    board.check(bench->rep_step == expect.step && bench->rep_slewing == expect.slewing && bench->rep_epoch == expect.epoch,
                "replica %llu step/slewing/epoch %d%d%d expected %d%d%d", (unsigned long long)replicas, bench->rep_step,
                bench->rep_slewing, bench->rep_epoch, expect.step, expect.slewing, expect.epoch);
    if (!expect.idle_sample)
      board.check(shaped == expect.shaped, "replica %llu phase %u shaped %d expected %d", (unsigned long long)replicas,
                  phase, shaped, expect.shaped);

    // Chips against the reference code at the position the design reports
    board.check(bench->rep_prompt == reference_chip(phase) && bench->rep_early == reference_chip(phase + 1) &&
                    bench->rep_late == reference_chip(static_cast<int64_t>(phase) - 1),
                "replica %llu chips differ from the reference code at half-chip %u", (unsigned long long)replicas, phase);

    // Position accounting from the NCO carries and the completed slews
    const uint64_t valid_cycle = cycle - 1;
    if (expect.idle_sample) {
      ++idle_replicas;
      continue;
    }
    if (last_idle_cycle > last_accounted) {
      nco_phase = 0;
      nco_carry = false;
      expected_shift = 0;
      carries = 0;
      last_chip = 1;
    }
    last_accounted = valid_cycle;
    if (nco_carry) ++carries;
    int64_t increment = static_cast<int64_t>(config.chip_rate) + expect.offset;
    increment = increment < 0 ? 0 : (increment > int64_t(unsigned_max(48)) ? int64_t(unsigned_max(48)) : increment);
    const uint64_t sum = nco_phase + static_cast<uint64_t>(increment);
    nco_carry = (sum >> 48) & 1;
    nco_phase = sum & unsigned_max(48);

    if (bench->rep_slewing) ++slewing_replicas;
    if (bench->rep_step) ++steps_seen;
    if (bench->rep_epoch) ++epochs;
    if (!bench->rep_slewing && !busy_during && !pending_count) {
      const int64_t span = 2 * static_cast<int64_t>(taken.period);
      const int64_t position = ((2 + static_cast<int64_t>(carries) + expected_shift) % span + span) % span;
      board.check(position == phase, "replica %llu phase %u but carries and slews give %lld",
                  (unsigned long long)replicas, phase, (long long)position);
      ++position_checks;
    }
    ++run_samples;
    if (bench->rep_step) ++run_steps;
    if (phase / 2 != last_chip) ++chip_changes;
    last_chip = phase / 2;
  }

  std::printf("compared %llu replica samples (%llu in IDLE, %llu slewing) and %llu cycles of busy\n",
              (unsigned long long)replicas, (unsigned long long)idle_replicas, (unsigned long long)slewing_replicas,
              (unsigned long long)cycles);
  std::printf("steps %llu, epochs %llu, position checks %llu, slews accepted %llu (delay steps absorbed %llu, "
              "advance steps %llu)\n",
              (unsigned long long)steps_seen, (unsigned long long)epochs, (unsigned long long)position_checks,
              (unsigned long long)model.accepted_slews(), (unsigned long long)model.absorbed(),
              (unsigned long long)model.advance_steps());

  // CHIP COUNT AGAINST THE PROGRAMMED RATE
  bool count_ok = true;
  if (count_check) {
    const double expected_half_chips =
        std::floor(static_cast<double>(run_samples - 1) * config.chip_rate / 281474976710656.0);
    const double seconds = run_samples / kBasebandRate;
    const double measured_rate = run_steps / 2.0 / seconds;
    std::printf("count: %llu samples, %llu half-chip steps (%.2f expected), %llu prompt chip changes, "
                "%.1f chip/s measured against %.1f chip/s programmed\n",
                (unsigned long long)run_samples, (unsigned long long)run_steps, expected_half_chips,
                (unsigned long long)chip_changes, measured_rate, chips_per_second);
    count_ok = run_steps == expected_half_chips &&
               std::fabs(static_cast<double>(chip_changes) - run_steps / 2.0) <= 1.0 &&
               std::fabs(measured_rate - chips_per_second) <= 1.0 / seconds;
  }

  if (coast_pulses) {
    std::printf("%llu samples taken while coasting\n", (unsigned long long)coast_samples);
    if (coast_samples == 0) finish_fail("no sample while coasting");
    std::printf("coast rate compared in %llu cycles, nonzero in %llu, %llu samples in the mean\n",
                (unsigned long long)coast_rate_checks, (unsigned long long)coast_rate_nonzero,
                (unsigned long long)model.coast_mean_samples());
    if (locks_held && coast_rate_nonzero == 0) finish_fail("the coast rate never left zero");
  }
  if (reset_at) std::printf("reset in mid-run before cycle %llu, %llu cycles checked in reset\n",
                          (unsigned long long)reset_cycle, (unsigned long long)reset_checks);
  std::printf("checks %llu, mismatches %llu\n", (unsigned long long)board.compared(),
              (unsigned long long)board.mismatches());
  if (board.mismatches()) finish_fail("%llu mismatches", (unsigned long long)board.mismatches());
  if (replicas == 0) finish_fail("no replica compared");
  if (!count_ok) finish_fail("chip count differs from the programmed rate");
  if (slews.count && model.accepted_slews() == 0) finish_fail("no slew was accepted");
  std::printf("PASS\n");
  return 0;
}
