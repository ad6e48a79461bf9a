#include "supervisor_model.h"

namespace apd {

const char* state_name(int state) {
  static const char* const kNames[] = {"IDLE",          "AGC_SETTLE",     "PN_SEARCH",
                                       "PN_VERIFY",     "CODE_PULLIN",    "CARRIER_SWEEP",
                                       "CARRIER_VERIFY", "CARRIER_TRACK", "SYMBOL_SYNC",
                                       "DATA_VALID"};
  return state >= 0 && state <= kDataValid ? kNames[state] : "?";
}

uint32_t SupervisorEvents::packed() const {
  const bool fields[] = {agc_settled,     acq_detect,      acq_verified,         acq_verify_fail,
                         acq_search_wrap, pn_lock,         pn_miss,              code_settled,
                         timing_settled,
                         timing_no_transition, carrier_prelock, carrier_lock, carrier_settled,
                         symbol_lock,     ambiguity_resolved};
  uint32_t value = 0;
  for (bool field : fields) value = (value << 1) | (field ? 1u : 0u);
  return value;
}

void SupervisorModel::reset() {
  *this = SupervisorModel(__builtin_ctzll(prescale_));
}

// Intervals of eval_len strobes; a lock clear at every strobe of dropout_count intervals in a row
// is lost at the strobe that ends the last one.
bool SupervisorModel::Watch::update(bool watching, bool lock, bool strobe,
                                    const SupervisorConfig& config) {
  if (!watching) {
    *this = Watch();
    return false;
  }
  if (!strobe) return false;
  const uint32_t length = config.eval_len == 0 ? 1 : config.eval_len;
  const uint32_t needed = config.dropout_count == 0 ? 1 : config.dropout_count;
  seen = seen || lock;
  ++strobes;
  if (strobes < length) return false;
  strobes = 0;
  const bool interval_missing = !seen;
  seen = false;
  if (!interval_missing) {
    missing = 0;
    return false;
  }
  if (missing < 255) ++missing;
  return missing >= needed;
}

uint32_t SupervisorModel::timeout_limit(const SupervisorConfig& config) const {
  switch (state_) {
    case kAgcSettle: return config.timeout_agc;
    case kPnVerify: return fast_ ? config.timeout_reacq : 0;
    case kCodePullin: return config.timeout_pullin;
    case kCarrierSweep: return fast_ ? config.timeout_reacq : config.timeout_sweep;
    case kCarrierVerify: return config.timeout_cverify;
    case kCarrierTrack: return config.timeout_ctrack;
    case kSymbolSync: return config.timeout_symsync;
    default: return 0;
  }
}

void SupervisorModel::step(const SupervisorInputs& inputs, const SupervisorConfig& config) {
  const SupervisorEvents& events = inputs.events;

  // Dropouts, from the watch of the current state
  const bool watch_pn = state_ >= kCodePullin && !(entry_ && state_ == kCodePullin);
  const bool watch_carrier = state_ >= kCarrierTrack;
  const bool watch_symbol = state_ == kDataValid;
  const bool pn_lost = pn_.update(watch_pn, events.pn_lock, inputs.hsym, config);
  const bool carrier_lost = carrier_.update(watch_carrier, events.carrier_lock, inputs.hsym, config);
  const bool symbol_lost = symbol_.update(watch_symbol, events.symbol_lock, inputs.hsym, config);
  const bool ambiguity_lost = watch_symbol && !events.ambiguity_resolved;

  // Timeout in the last cycle of the first limit x prescale cycles
  const uint32_t limit = timeout_limit(config);
  const uint64_t elapsed = cycles_in_state_ + 1;
  const bool timed_out = limit != 0 && elapsed % prescale_ == 0 && elapsed / prescale_ >= limit;

  int target = state_;
  if (state_ == kPnVerify || (state_ >= kCodePullin && !events.pn_lock)) target = kPnSearch;
  else if (state_ >= kCarrierTrack && !events.carrier_lock) target = kCarrierSweep;
  else if (state_ == kCarrierVerify) target = kCarrierSweep;

  // A store is used for a fast pass only while it is younger than timeout_reacq, if that is set
  const bool young = config.timeout_reacq == 0 || age_ / prescale_ < config.timeout_reacq;
  const bool fast_allowed = config.reacq_enable && stored_ && young;
  const int pn_dropout_target = fast_allowed ? kPnVerify : kPnSearch;

  int next = state_;
  bool went_dropout = false;
  bool went_timeout = false;
  auto dropout_to = [&](int state) {
    next = state;
    went_dropout = true;
  };
  auto timeout_to_target = [&]() {
    next = target;
    went_timeout = true;
  };

  if (!inputs.enable) {
    next = kIdle;
  } else {
    switch (state_) {
      case kIdle: next = kAgcSettle; break;
      case kAgcSettle:
        if (events.agc_settled) next = kPnSearch;
        else if (timed_out) went_timeout = true;
        break;
      case kPnSearch:
        if (events.acq_detect) next = kPnVerify;
        break;
      case kPnVerify:
        if (events.acq_verified) next = kCodePullin;
        else if (events.acq_verify_fail) next = kPnSearch;
        else if (timed_out) timeout_to_target();
        break;
      case kCodePullin:
        if (pn_lost) dropout_to(kPnSearch);
        else if (events.code_settled && (events.timing_settled || events.timing_no_transition))
          next = kCarrierSweep;
        else if (timed_out) timeout_to_target();
        break;
      case kCarrierSweep:
        if (pn_lost) dropout_to(kPnSearch);
        else if (events.carrier_prelock && !entry_) next = kCarrierVerify;
        else if (timed_out) timeout_to_target();
        break;
      case kCarrierVerify:
        if (pn_lost) dropout_to(kPnSearch);
        else if (events.carrier_lock) next = kCarrierTrack;
        else if (!events.carrier_prelock) next = kCarrierSweep;
        else if (timed_out) timeout_to_target();
        break;
      case kCarrierTrack:
        if (pn_lost) dropout_to(pn_dropout_target);
        else if (carrier_lost) dropout_to(kCarrierSweep);
        else if (events.carrier_settled) next = kSymbolSync;
        else if (timed_out) timeout_to_target();
        break;
      case kSymbolSync:
        if (pn_lost) dropout_to(pn_dropout_target);
        else if (carrier_lost) dropout_to(kCarrierSweep);
        else if (events.symbol_lock && events.ambiguity_resolved) next = kDataValid;
        else if (timed_out) timeout_to_target();
        break;
      case kDataValid:
        if (pn_lost) dropout_to(pn_dropout_target);
        else if (carrier_lost) dropout_to(kCarrierSweep);
        else if (symbol_lost || ambiguity_lost) dropout_to(kSymbolSync);
        break;
      default: next = kIdle; break;
    }
  }

  const bool reentry = went_timeout && next == state_;
  const bool symbol_timeout = went_timeout && state_ == kSymbolSync;
  const bool changes = next != state_ || reentry;
  last_reentry_ = reentry;

  // Fast pass flag
  bool fast_next = fast_;
  if (changes) {
    if (went_dropout && state_ >= kCarrierTrack)
      fast_next = fast_allowed && (next == kPnVerify || next == kCarrierSweep);
    else
      fast_next = fast_ && !went_timeout && next == state_ + 1 && next <= kCarrierVerify;
  }

  const bool watched = events.pn_lock && (events.carrier_lock || !watch_carrier) &&
                       (events.symbol_lock || !watch_symbol);

  // Doppler store, from the current state and lock hold
  if (state_ == kIdle || state_ == kPnSearch) {
    stored_ = false;
  } else if (inputs.hsym && state_ >= kCarrierTrack && !fast_ && locks_held_ && watched &&
             !events.pn_miss) {
    stored_ = true;
    stored_doppler_ = inputs.doppler;
    age_ = 0;
  } else if (age_ < age_limit_) {
    ++age_;
  }

  // Lock hold: every watched lock at the latest strobe, frozen by a missed hold-in dwell
  const bool tracking = state_ >= kCodePullin;
  const bool holdoff = holdoff_left_ > 0;
  if (changes || entry_ || !tracking || events.pn_miss) {
    locks_held_ = false;
  } else if (inputs.hsym) {
    locks_held_ = watched && !holdoff;
  }
  if (events.pn_miss) holdoff_left_ = holdoff_length_;
  else if (!tracking) holdoff_left_ = 0;
  else if (holdoff) --holdoff_left_;

  // No-transition flag
  if (symbol_timeout) notrans_ = true;
  else if (changes && (next == kIdle || next == kDataValid)) notrans_ = false;

  // SYMBOL_SYNC timing out into itself restarts the DTTL without an entry
  entry_ = changes && !(symbol_timeout && reentry);
  dttl_restart_ = symbol_timeout;
  dropout_ = went_dropout;
  timeout_ = went_timeout;
  fast_ = fast_next;
  cycles_in_state_ = changes ? 0 : cycles_in_state_ + 1;
  state_ = next;
}

SupervisorOutputs SupervisorModel::outputs(const SupervisorConfig& config) const {
  SupervisorOutputs out;
  out.state = state_;
  out.entry = entry_;
  out.dttl_restart = dttl_restart_;
  out.fast_reacq = fast_;
  out.locks_held = locks_held_;
  out.coast = fast_ && state_ == kPnVerify;
  out.window = config.reacq_window;
  out.stored_doppler = stored_doppler_;
  out.dropout = dropout_;
  out.timeout = timeout_;
  out.notrans = notrans_;
  return out;
}

}  // namespace apd
