#include "chain_driver.h"

#include <algorithm>
#include <cstdio>
#include <string>
#include <cstdlib>
#include <cmath>
#include <stdexcept>

#include "expect.h"
#include "profiles.h"
#include "registers.h"

namespace apd {

namespace {

constexpr uint64_t kPollInterval = 2048;

}  // namespace

const char* state_name(unsigned state) {
  static const char* const names[] = {"IDLE",          "AGC_SETTLE",     "PN_SEARCH",
                                      "PN_VERIFY",     "CODE_PULLIN",    "CARRIER_SWEEP",
                                      "CARRIER_VERIFY", "CARRIER_TRACK", "SYMBOL_SYNC",
                                      "DATA_VALID"};
  return state < 10 ? names[state] : "UNKNOWN";
}

std::map<uint32_t, uint32_t> ChainDriver::design_words() const {
  std::map<uint32_t, uint32_t> words;
  for (const ConfigRegister& reg : config_registers()) words[reg.address] = reg.reset;

  auto put = [&words](uint32_t address, uint32_t mask, uint64_t value) {
    words[address] = field_put(words[address], mask, value);
  };

  // BASE PROFILE
  const std::vector<ProfileField>* profile = settings_profile(setup_.profile);
  if (!profile) throw std::runtime_error("unknown settings profile '" + setup_.profile + "'");
  for (const ProfileField& entry : *profile) {
    const ConfigField* field = find_field(entry.name);
    if (!field) {
      throw std::runtime_error(std::string("profile field ") + entry.name +
                               " is not in the register header");
    }
    put(field->address, field->mask, entry.value);
  }

  // FIELDS FROM THE UNIT NOTES
  for (const ConfigField& field : config_fields()) {
    const std::string text = setup_.registers.text(field.name);
    if (text.empty()) continue;
    const long long value = std::strtoll(text.c_str(), nullptr, 0);
    put(field.address, field.mask, static_cast<uint64_t>(value));
  }

  // FIELDS FROM THE STIMULUS
  const SignalConfig& signal = setup_.signal;
  const double rate = signal.sample_rate;
  const uint64_t chip_word = chip_rate_word(signal.chip_rate, rate);
  put(APD_FE_IF_WORD, APD_FE_IF_WORD_IF_WORD_MASK,
      static_cast<uint64_t>(nco_word(signal.if_frequency + setup_.if_offset, rate)));
  put(APD_CG_CHIP_RATE_LO, APD_CG_CHIP_RATE_LO_CHIP_RATE_LO_MASK, chip_word & 0xffffffffu);
  put(APD_CG_CHIP_RATE_HI, APD_CG_CHIP_RATE_HI_CHIP_RATE_HI_MASK, chip_word >> 32);
  put(APD_CG_LFSR1_TAPS, APD_CG_LFSR1_TAPS_LFSR1_TAPS_MASK, setup_.code.lfsr1_taps);
  put(APD_CG_LFSR1_INIT, APD_CG_LFSR1_INIT_LFSR1_INIT_MASK, setup_.code.lfsr1_init);
  put(APD_CG_LFSR2_TAPS, APD_CG_LFSR2_TAPS_LFSR2_TAPS_MASK, setup_.code.lfsr2_taps);
  put(APD_CG_LFSR2_INIT, APD_CG_LFSR2_INIT_LFSR2_INIT_MASK, setup_.code.lfsr2_init);
  put(APD_CG_CODE, APD_CG_CODE_LFSR1_LEN_MASK, setup_.code.lfsr1_stages - 1);
  put(APD_CG_CODE, APD_CG_CODE_LFSR2_LEN_MASK, setup_.code.lfsr2_stages - 1);
  put(APD_CG_CODE, APD_CG_CODE_GOLD_MASK, setup_.code.gold ? 1 : 0);
  put(APD_CG_PERIOD, APD_CG_PERIOD_PERIOD_MASK, setup_.code.period);
  put(APD_SS_HSYM_RATE, APD_SS_HSYM_RATE_HSYM_RATE_MASK,
      half_symbol_rate_word(signal.symbol_rate, rate));
  put(APD_DLL_AID_RATIO, APD_DLL_AID_RATIO_AID_RATIO_MASK,
      static_cast<uint64_t>(std::llround(signal.chip_rate / signal.rf_frequency * 536870912.0)));
  return words;
}

bool ChainDriver::program() {
  const std::map<uint32_t, uint32_t> words = design_words();
  bool clean = true;
  for (const auto& entry : words) clean &= bench_.write(entry.first, entry.second);
  CHECK(clean, "a shadow write of the design point returned PSLVERR");

  bench_.write(APD_IRQ_STATUS, APD_IRQ_APPLY_ERROR);
  bench_.write(APD_APPLY, APD_APPLY_GO_MASK);
  const uint32_t causes = bench_.read(APD_IRQ_STATUS);
  CHECK((causes & APD_IRQ_APPLY_ERROR) == 0, "apply of the design point in IDLE was refused");

  size_t wrong = 0;
  for (const auto& entry : words) {
    const uint32_t active = bench_.read(entry.first + APD_ACTIVE_OFFSET);
    if (active != entry.second) {
      if (wrong < 4) {
        std::printf("active 0x%03x reads 0x%08x, applied 0x%08x\n", entry.first + APD_ACTIVE_OFFSET,
                    active, entry.second);
      }
      ++wrong;
    }
  }
  CHECK(wrong == 0, "%zu active registers differ from the applied design point", wrong);
  return clean && wrong == 0;
}

bool ChainDriver::apply_runtime(const CaseFile& fields) {
  std::map<uint32_t, uint32_t> words;
  size_t count = 0;
  for (const ConfigField& field : config_fields()) {
    const std::string text = fields.text(field.name);
    if (text.empty()) continue;
    const ConfigRegister* owner = nullptr;
    for (const ConfigRegister& reg : config_registers()) {
      if (reg.address == field.address) owner = &reg;
    }
    if (!CHECK(owner && (owner->structural & field.mask) == 0,
               "%s is not a run-time field and cannot be applied outside IDLE", field.name)) {
      return false;
    }
    if (!words.count(field.address)) {
      words[field.address] = bench_.read(field.address + APD_ACTIVE_OFFSET);
    }
    const long long value = std::strtoll(text.c_str(), nullptr, 0);
    words[field.address] =
        field_put(words[field.address], field.mask, static_cast<uint64_t>(value));
    ++count;
  }

  bool clean = true;
  for (const auto& entry : words) clean &= bench_.write(entry.first, entry.second);
  bench_.write(APD_IRQ_STATUS, APD_IRQ_APPLY_ERROR);
  bench_.write(APD_APPLY, APD_APPLY_GO_MASK);
  const bool refused = (bench_.read(APD_IRQ_STATUS) & APD_IRQ_APPLY_ERROR) != 0;
  size_t wrong = 0;
  for (const auto& entry : words) {
    wrong += bench_.read(entry.first + APD_ACTIVE_OFFSET) != entry.second ? 1 : 0;
  }
  Report::get().note("applied %zu run-time fields in %zu registers from %s in state %s", count,
                     words.size(), fields.path().c_str(), state_name(state()));
  return CHECK(clean && !refused && wrong == 0,
               "run-time apply: writes clean %d, refused %d, %zu active registers differ",
               clean ? 1 : 0, refused ? 1 : 0, wrong);
}

void ChainDriver::enable(bool on) {
  control_ = on ? APD_CTRL_ENABLE_MASK : 0;
  bench_.write(APD_CTRL, control_);
}

unsigned ChainDriver::state() {
  const uint32_t value = bench_.read(APD_RX_STATE);
  return APD_GET(value, APD_RX_STATE_STATE);
}

bool ChainDriver::wait_for_state(unsigned target, uint64_t budget) {
  const uint64_t start = bench_.cycle();
  while (bench_.cycle() - start < budget) {
    const unsigned now = state();
    if (now != last_state_) {
      std::printf("cycle %10llu (%8.3f ms): %s\n", static_cast<unsigned long long>(bench_.cycle()),
                  bench_.cycle() / setup_.signal.sample_rate * 1e3, state_name(now));
      std::fflush(stdout);
      last_state_ = now;
      changes_.emplace_back(bench_.cycle(), now);
      if (verbose_) print_status();
    }
    if (now == target) return true;
    if (verbose_ && (now == APD_STATE_PN_SEARCH || now == APD_STATE_PN_VERIFY)) trace_dwells();
    bench_.run(kPollInterval);
    record_beats();
  }
  return false;
}

void ChainDriver::record_beats() {
  const std::vector<uint8_t>& beats = bench_.axis().beats();
  while (beats_seen_ < beats.size()) {
    decisions_.push_back(hard_decision(beats[beats_seen_]));
    soft_values_.push_back(soft_value(beats[beats_seen_]));
    sent_at_beat_.push_back(bench_.generator().symbol_now());
    position_at_beat_.push_back(bench_.generator().symbol_position());
    ++beats_seen_;
  }
}

bool ChainDriver::collect(size_t count, uint64_t budget, bool require_data_valid) {
  const uint64_t start = bench_.cycle();
  const size_t target = decisions_.size() + count;
  uint64_t next_poll = bench_.cycle() + 16 * kPollInterval;
  while (decisions_.size() < target) {
    if (bench_.cycle() - start >= budget) {
      Report::get().fail("only %zu of %zu soft symbols arrived within %llu cycles",
                         decisions_.size() + count - target, count,
                         static_cast<unsigned long long>(budget));
      return false;
    }

    bench_.tick();

    if (require_data_valid && bench_.cycle() >= next_poll) {
      next_poll = bench_.cycle() + 16 * kPollInterval;
      const unsigned now = state();
      record_beats();
      if (now != APD_STATE_DATA_VALID) {
        Report::get().fail("receive state left DATA_VALID for %s at cycle %llu", state_name(now),
                           static_cast<unsigned long long>(bench_.cycle()));
        last_state_ = now;
        print_status();
        return false;
      }
    }
  }
  return true;
}

// The beat of symbol k leaves a fixed pipeline delay after the end of sent
// symbol k + offset, so its lag behind that boundary shows the timing loop.
void ChainDriver::print_timing(size_t first, size_t last, const Alignment& alignment) {
  const size_t block = 100;
  const std::vector<uint8_t>& sent = bench_.generator().symbols();
  for (size_t start = first; start < last; start += block) {
    const size_t stop = std::min(last, start + block);
    double sum = 0.0, square = 0.0;
    size_t errors = 0;
    for (size_t index = start; index < stop; ++index) {
      const double boundary = static_cast<double>(static_cast<int64_t>(index) + alignment.offset + 1);
      const double lag = position_at_beat_[index] - boundary;
      sum += lag;
      square += lag * lag;
      const int64_t position = static_cast<int64_t>(index) + alignment.offset;
      if (position >= 0 && position < static_cast<int64_t>(sent.size())) {
        errors += decisions_[index] != (sent[position] ^ (alignment.inverted ? 1 : 0)) ? 1 : 0;
      }
    }
    const double count = static_cast<double>(stop - start);
    const double mean = sum / count;
    std::printf("  beats %5zu-%5zu: lag %.4f symbol (rms %.4f), %zu errors\n", start, stop - 1,
                mean, std::sqrt(std::max(0.0, square / count - mean * mean)), errors);
  }
  std::fflush(stdout);
}

bool ChainDriver::collect_checked(size_t count, uint64_t budget, const char* label) {
  const size_t first = decisions_.size();
  if (collect(count, budget)) return true;
  if (decisions_.size() >= first + 64) {
    const std::string text = std::string(label) + ", before the state left DATA_VALID";
    check_symbols(first, decisions_.size(), text.c_str());
  }
  return false;
}

void ChainDriver::forget_beats() {
  record_beats();
  decisions_.clear();
  soft_values_.clear();
  sent_at_beat_.clear();
  position_at_beat_.clear();
}

Alignment ChainDriver::align(size_t first, size_t window) {
  if (first + window > decisions_.size()) return Alignment();
  const int64_t latest = static_cast<int64_t>(sent_at_beat_[first]) - static_cast<int64_t>(first);
  return align_symbols(decisions_, first, window, bench_.generator().symbols(), latest - 96,
                       latest + 1, window / 8);
}

bool ChainDriver::check_symbols(size_t first, size_t last, const char* label) {
  const size_t window = 64;
  const Alignment alignment = align(first, window);
  const bool found = CHECK(alignment.found,
                           "%s: no alignment of the first %zu soft symbols to the sent data "
                           "(best %zu of %zu agree)",
                           label, window, alignment.agree, window);
  if (!found) {
    print_timing(first, last, alignment);
    return false;
  }
  const size_t errors =
      count_symbol_errors(decisions_, first, last, bench_.generator().symbols(), alignment);
  const size_t sent_first = static_cast<size_t>(static_cast<int64_t>(first) + alignment.offset);
  const size_t reference =
      bench_.generator().reference_errors(sent_first, sent_first + (last - first));
  double magnitude = 0.0;
  size_t zeros = 0;
  for (size_t index = first; index < last; ++index) {
    magnitude += std::abs(soft_values_[index]);
    zeros += soft_values_[index] == 0 ? 1 : 0;
  }
  if (verbose_ || errors > 0) print_timing(first, last, alignment);
  Report::get().note("%s: mean soft magnitude %.2f LSB, %zu zero values, ideal coherent receiver "
                     "on the same samples makes %zu errors",
                     label, magnitude / (last - first), zeros, reference);
  const int64_t latency =
      static_cast<int64_t>(sent_at_beat_[first]) - (static_cast<int64_t>(first) + alignment.offset);
  Report::get().note("%s: %zu soft symbols, first is sent symbol %lld (%lld symbols before the "
                     "beat), sign %s, %zu errors",
                     label, last - first, static_cast<long long>(first + alignment.offset),
                     static_cast<long long>(latency), alignment.inverted ? "inverted" : "direct",
                     errors);
  // Symbol errors allowed by ideal BPSK at the stimulus Es/N0 less the
  // 0.3 dB implementation margin of the requirements, at 99.9% confidence
  const SignalConfig& signal = bench_.generator().config();
  const double es_n0 = es_n0_db(signal.cn0_dbhz, signal.symbol_rate);
  const double rate = bpsk_symbol_error(es_n0 - 0.3);
  const double mean = rate * (last - first);
  const size_t allowed = setup_.max_symbol_errors >= 0
                             ? static_cast<size_t>(setup_.max_symbol_errors)
                             : poisson_quantile(mean, 0.999);
  Report::get().note("%s: Es/N0 %.2f dB, ideal BPSK less 0.3 dB gives %.2e, %.2f errors "
                     "expected, %zu allowed",
                     label, es_n0, rate, mean, allowed);
  return CHECK(errors <= allowed, "%s: %zu of %zu hard decisions wrong after alignment, %zu allowed",
               label, errors, last - first, allowed);
}

int32_t ChainDriver::doppler_word() {
  bench_.write(APD_CTRL, control_ | APD_CTRL_SNAPSHOT_MASK);
  return static_cast<int32_t>(bench_.read(APD_CR_DOPPLER));
}

void ChainDriver::print_status() {
  bench_.write(APD_CTRL, control_ | APD_CTRL_SNAPSHOT_MASK);
  std::printf("  RX_EVENTS 0x%03x IRQ_STATUS 0x%03x DROPOUT_COUNT 0x%08x\n",
              bench_.read(APD_RX_EVENTS), bench_.read(APD_IRQ_STATUS),
              bench_.read(APD_DROPOUT_COUNT));
  for (const StatusRegister& reg : status_registers()) {
    std::printf("  %-18s 0x%08x\n", reg.name, bench_.read(reg.address));
  }
  std::fflush(stdout);
}

void ChainDriver::trace_dwells() {
  bench_.write(APD_CTRL, control_ | APD_CTRL_SNAPSHOT_MASK);
  const uint32_t counts = bench_.read(APD_ACQ_COUNTS);
  if (counts == last_dwell_counts_) return;
  last_dwell_counts_ = counts;
  std::printf("  dwell %u detections %u: peak %u energy %u threshold %u floor %u crossings %u\n",
              APD_GET(counts, APD_ACQ_COUNTS_DWELLS), APD_GET(counts, APD_ACQ_COUNTS_DETECTIONS),
              APD_GET(bench_.read(APD_ACQ_PEAK_INDEX), APD_ACQ_PEAK_INDEX_INDEX),
              bench_.read(APD_ACQ_PEAK_ENERGY), bench_.read(APD_ACQ_THRESHOLD),
              bench_.read(APD_ACQ_NOISE_FLOOR), bench_.read(APD_ACQ_CROSS_COUNT));
  std::fflush(stdout);
}

void ChainDriver::clear_causes() { bench_.write(APD_IRQ_STATUS, APD_IRQ_ALL); }

}  // namespace apd
