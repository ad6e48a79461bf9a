#include <cmath>
#include <cstdio>
#include <string>

#include "link_common.h"
#include "rng.h"

namespace apd {

namespace {

constexpr uint64_t kPollInterval = 128;
constexpr uint64_t kApplyMargin = 64;  // APB write, apply and RX_STATE read

// A lock, the states that watch it for dropouts and the state that its dropout enters
struct WatchedLock {
  const char* name;
  uint32_t mask;
  unsigned low;
  unsigned high;
  unsigned target;
};

const WatchedLock kLocks[] = {
    {"pn", APD_RX_EVENTS_PN_LOCK_MASK, APD_STATE_CODE_PULLIN, APD_STATE_DATA_VALID,
     APD_STATE_PN_SEARCH},
    {"carrier", APD_RX_EVENTS_CARRIER_LOCK_MASK, APD_STATE_CARRIER_TRACK, APD_STATE_DATA_VALID,
     APD_STATE_CARRIER_SWEEP},
    {"symbol", APD_RX_EVENTS_SYMBOL_LOCK_MASK, APD_STATE_DATA_VALID, APD_STATE_DATA_VALID,
     APD_STATE_SYMBOL_SYNC},
};

void write_dropout(Link& link, uint32_t eval_len, uint32_t count) {
  const uint32_t word = field_put(field_put(0, APD_SUP_DROPOUT_EVAL_LEN_MASK, eval_len),
                                  APD_SUP_DROPOUT_DROPOUT_COUNT_MASK, count);
  link.bench().write(APD_SUP_DROPOUT, word);
}

// Locks that the state watches and that read clear
uint32_t missing_locks(uint32_t events, unsigned state) {
  uint32_t missing = 0;
  for (const WatchedLock& lock : kLocks) {
    if (state >= lock.low && state <= lock.high && (events & lock.mask) == 0) {
      missing |= lock.mask;
    }
  }
  return missing;
}

std::string lock_names(uint32_t masks) {
  std::string names;
  for (const WatchedLock& lock : kLocks) {
    if (masks & lock.mask) names += std::string(" ") + lock.name;
  }
  return names.empty() ? " none" : names;
}

}  // namespace

void test_dropout_apply(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(1.0);

  const std::string name = link_text("lock", "symbol");
  const WatchedLock* lock = nullptr;
  for (const WatchedLock& entry : kLocks) {
    if (name == entry.name) lock = &entry;
  }
  if (!CHECK(lock != nullptr, "unknown lock '%s'", name.c_str())) return;
  const double half_symbol = setup.signal.sample_rate / (2.0 * setup.signal.symbol_rate);
  const uint32_t fade_eval_len = static_cast<uint32_t>(link_number("eval_len", 1000));
  const uint32_t fade_count = static_cast<uint32_t>(link_number("dropout_count", 2));
  const uint32_t new_eval_len = static_cast<uint32_t>(link_number("new_eval_len", 1));
  const uint32_t new_count = static_cast<uint32_t>(link_number("new_dropout_count", 1));
  const double missing_strobes = link_number("missing_strobes", 8);

  // FADE SETTINGS
  // More hold-in misses keep PN lock through the carrier and symbol dropouts, and a margin above
  // any count keeps the resolver from dropping on noise, so that the locks go one at a time.
  if (!link.bring_up(link.cycles(40.0))) return;
  write_dropout(link, fade_eval_len, fade_count);
  link.write_field(APD_ACQ_VERIFY, APD_ACQ_VERIFY_HOLDIN_MISSES_MASK,
                   static_cast<uint32_t>(link_number("holdin_misses", 12)));
  link.write_field(APD_SS_AMBIGUITY, APD_SS_AMBIGUITY_AMBIG_MARGIN_MASK,
                   static_cast<uint32_t>(link_number("ambig_margin", 255)));
  CHECK(link.apply(), "apply of the fade settings refused");
  if (!CHECK(link.hold(link.cycles(1.0), APD_STATE_DATA_VALID, APD_STATE_DATA_VALID),
             "DATA_VALID left before the fade (state %s)", state_name(link.state()))) {
    return;
  }

  // FADE UNTIL ONLY THIS LOCK HAS BEEN MISSING FOR A WHILE
  bench.generator().set_signal(false);
  const uint64_t fade_start = bench.cycle();
  const uint64_t missing_cycles = static_cast<uint64_t>(std::ceil(missing_strobes * half_symbol));
  uint64_t clear_since = 0;
  bool clear = false;
  uint32_t missing = 0;
  while (true) {
    const unsigned state = link.poll();
    if (!CHECK(state >= lock->low && state <= lock->high,
               "%s lock no longer watched (state %s) %.3f ms into the fade", lock->name,
               state_name(state), link.milliseconds(bench.cycle() - fade_start))) {
      return;
    }
    const uint32_t events = link.events();
    missing = missing_locks(events, state);
    if (setup.verbose) {
      std::printf("cycle %llu state %s events 0x%03x\n",
                  static_cast<unsigned long long>(bench.cycle()), state_name(state), events);
    }
    if (events & lock->mask) {
      clear = false;
    } else if (!clear) {
      clear = true;
      clear_since = bench.cycle();
    } else if (bench.cycle() - clear_since >= missing_cycles && missing == lock->mask) {
      break;
    }
    if (!CHECK(bench.cycle() - fade_start < link.cycles(60.0),
               "no apply point for the %s lock within 60 ms of the fade", lock->name)) {
      return;
    }
    bench.run(kPollInterval);
  }

  // SHORTER INTERVAL IN MID-FADE
  const unsigned state_at_apply = link.state();
  const uint32_t dropouts_before = link.dropouts();
  write_dropout(link, new_eval_len, new_count);
  if (!CHECK(link.apply(), "apply in mid-fade refused")) return;
  const uint64_t applied = bench.cycle();

  // The interval in progress ends within new_eval_len strobes, or at the next one when it is
  // already that long, and new_count missing intervals follow.
  const double bound_strobes = (new_count + 1.0) * new_eval_len;
  const uint64_t deadline =
      applied + static_cast<uint64_t>(std::ceil((bound_strobes + 1.0) * half_symbol)) +
      kApplyMargin;
  unsigned state = link.poll();
  while (state >= lock->low && state <= lock->high && bench.cycle() < deadline) {
    bench.run(16);
    state = link.poll();
  }
  const uint64_t left = bench.cycle();
  const uint32_t dropouts = link.dropouts() - dropouts_before;
  Report::get().note("%s lock clear %.3f ms into the fade; eval_len %u and dropout_count %u "
                     "applied by cycle %llu, after %.1f strobes, in %s with%s missing; %s "
                     "after %.2f half-symbols, %u dropouts",
                     lock->name, link.milliseconds(clear_since - fade_start), new_eval_len,
                     new_count, static_cast<unsigned long long>(applied),
                     (applied - clear_since) / half_symbol, state_name(state_at_apply),
                     lock_names(missing).c_str(), state_name(state),
                     (left - applied) / half_symbol, dropouts);
  CHECK(state == lock->target, "state %s %.1f half-symbols after the apply, expected %s",
        state_name(state), (left - applied) / half_symbol, state_name(lock->target));
  CHECK_EQ(dropouts, 1u, "dropouts after the apply");
}

void test_aid_ratio_apply(VerilatedContext* context, const TestSetup& setup) {
  TopBench bench(context, setup.signal, make_code(setup.code), setup.seed);
  SpeedGuard speed(bench);
  bench.watchdog().arm(setup.max_cycles);
  ChainDriver chain(bench, setup);
  Link link(bench, chain, setup);
  bench.axis().set_ready_probability(1.0);
  Rng random(setup.seed, "aid_ratio_apply");

  // One percent either side of Rc / f_RF for 3.08 Mchip/s at 2.1 GHz
  const uint32_t ratios[] = {779537, 795285};
  const unsigned applies = static_cast<unsigned>(link_number("applies", 120));
  const uint64_t shortest = static_cast<uint64_t>(link_number("shortest", 200));
  const uint64_t longest = static_cast<uint64_t>(link_number("longest", 2000));

  if (!link.bring_up(link.cycles(40.0))) return;
  if (!CHECK(link.hold(link.cycles(2.0), APD_STATE_DATA_VALID, APD_STATE_DATA_VALID),
             "DATA_VALID left before the applies (state %s)", state_name(link.state()))) {
    return;
  }

  // RATIO APPLIES IN AIDED TRACK
  const uint32_t dropouts_before = link.dropouts();
  const uint64_t start = bench.cycle();
  unsigned accepted = 0;
  for (unsigned index = 0; index < applies; ++index) {
    bench.run(shortest + random.below(longest - shortest + 1));
    bench.write(APD_DLL_AID_RATIO, ratios[index % 2]);
    accepted += link.apply() ? 1 : 0;
    if (!CHECK(link.poll() == APD_STATE_DATA_VALID, "DATA_VALID left after %u applies (state %s)",
               index + 1, state_name(link.state()))) {
      return;
    }
  }
  const uint32_t active =
      APD_GET(bench.read(APD_DLL_AID_RATIO + APD_ACTIVE_OFFSET), APD_DLL_AID_RATIO_AID_RATIO);
  Report::get().note("%u aid_ratio applies over %.3f ms in DATA_VALID", accepted,
                     link.milliseconds(bench.cycle() - start));
  CHECK_EQ(accepted, applies, "accepted applies");
  CHECK_EQ(active, ratios[(applies - 1) % 2], "active aid_ratio after the last apply");
  CHECK_EQ(link.dropouts(), dropouts_before, "dropouts during the applies");
}

}  // namespace apd
