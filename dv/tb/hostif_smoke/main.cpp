#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vapd_hostif.h"
#include "apb_master.h"
#include "apd_regs.h"
#include "axis_sink.h"
#include "check.h"
#include "options.h"
#include "rng.h"
#include "verilated.h"

namespace {

constexpr uint64_t kWatchdogCycles = 2'000'000;

struct ConfigRegister {
  uint32_t address;
  uint32_t reset;
  uint32_t writable;
  uint32_t structural;
  const char* name;
};

#define APD_CONFIG_ENTRY(reg) {reg, reg##_RESET, reg##_WRITABLE, reg##_STRUCTURAL, #reg},
const ConfigRegister kConfig[] = {APD_CONFIG_REGISTERS(APD_CONFIG_ENTRY)};
#undef APD_CONFIG_ENTRY

#define APD_STATUS_ENTRY(reg) reg,
const uint32_t kStatus[] = {APD_STATUS_REGISTERS(APD_STATUS_ENTRY)};
#undef APD_STATUS_ENTRY

const uint32_t kReadOnly[] = {APD_ID,           APD_RX_STATE,       APD_RX_EVENTS,
                              APD_FIFO_STATUS,  APD_SYMBOL_COUNT,   APD_OVERFLOW_COUNT,
                              APD_DROPOUT_COUNT};

constexpr int kStateIdle = APD_STATE_IDLE;
constexpr int kStateDataValid = APD_STATE_DATA_VALID;

// Event bit positions in the packed events bundle (MSB first in the package)
constexpr int kEventPnLock = 9;
constexpr int kEventCarrierLock = 3;
constexpr int kEventSymbolLock = 1;
constexpr int kEventSearchWrap = 10;

// Arbitrary-width bit vector, little-endian words
class Bits {
 public:
  explicit Bits(int width) : width_(width), words_((width + 31) / 32, 0) {}
  void set(int lsb, int width, uint64_t value) {
    for (int bit = 0; bit < width; ++bit) {
      const int index = lsb + bit;
      const uint32_t mask = 1u << (index % 32);
      if ((value >> bit) & 1) words_[index / 32] |= mask;
      else words_[index / 32] &= ~mask;
    }
  }
  uint64_t get(int lsb, int width) const {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      const int index = lsb + bit;
      value |= static_cast<uint64_t>((words_[index / 32] >> (index % 32)) & 1) << bit;
    }
    return value;
  }
  uint32_t word(int index) const { return words_[index]; }
  int words() const { return static_cast<int>(words_.size()); }
  uint64_t low64() const { return get(0, width_ < 64 ? width_ : 64); }

 private:
  int width_;
  std::vector<uint32_t> words_;
};

// Packed struct with its fields listed MSB first, as in the package
class Layout {
 public:
  Layout(std::initializer_list<std::pair<const char*, int>> fields) {
    int total = 0;
    for (const auto& field : fields) total += field.second;
    width_ = total;
    int lsb = total;
    for (const auto& field : fields) {
      lsb -= field.second;
      fields_.push_back({field.first, lsb, field.second});
    }
  }
  int width() const { return width_; }
  int lsb(const std::string& name) const { return find(name).lsb; }
  int width(const std::string& name) const { return find(name).width; }

 private:
  struct Field {
    std::string name;
    int lsb;
    int width;
  };
  const Field& find(const std::string& name) const {
    for (const auto& field : fields_)
      if (field.name == name) return field;
    std::fprintf(stderr, "no field %s\n", name.c_str());
    std::abort();
  }
  int width_ = 0;
  std::vector<Field> fields_;
};

const Layout kFrontendStatus{{"vga_gain", 8}, {"level", 16}, {"digital_gain", 16}};
const Layout kCodegenStatus{{"code_chip", 20}, {"rate_offset", 36}};
const Layout kAcqStatus{{"peak_index", 12}, {"peak_energy", 32}, {"noise_floor", 32},
                        {"threshold", 32},  {"cross_count", 13}, {"dwell_count", 16},
                        {"detect_count", 16}, {"bin", 6}, {"wrap_count", 16}};
const Layout kDllStatus{{"discriminator", 16}, {"integrator", 36}};
const Layout kCarrierStatus{{"doppler", 32}, {"lock_metric", 16}, {"arm_gain", 16},
                            {"falselock_count", 8}, {"doppler_avg", 32}};
const Layout kSymsyncStatus{{"gain", 16},       {"lock_metric", 16}, {"timing_error", 16},
                            {"count_even", 12}, {"count_odd", 12},   {"mid_parity", 1}};
const Layout kTelemetry{{"valid", 1}, {"cn0", 16}, {"esn0", 16}, {"doppler", 32}, {"code_phase", 21}};
const Layout kReacqCfg{{"enable", 1}, {"window", 8}, {"timeout_reacq", 16}};
const Layout kSupervisorCfg{{"timeout_agc", 16},     {"timeout_pullin", 16}, {"timeout_sweep", 16},
                            {"timeout_cverify", 16}, {"timeout_ctrack", 16}, {"timeout_symsync", 16},
                            {"eval_len", 16},        {"dropout_count", 8}};

const Layout kFrontendCfg{{"if_word", 32},  {"agc_ref", 16},    {"agc_shift", 4},
                          {"vga_init", 8},  {"vga_freeze", 1}, {"settle_len", 16}};
const Layout kCodegenCfg{{"chip_rate", 48}, {"lfsr1_taps", 20}, {"lfsr1_init", 20},
                         {"lfsr1_len", 5},  {"lfsr2_taps", 20}, {"lfsr2_init", 20},
                         {"lfsr2_len", 5},  {"gold", 1},        {"period", 20}};
const Layout kAcqCfg{{"seg_len", 7},       {"dwell_len", 16},  {"energy_shift", 5},
                     {"input_shift", 4},   {"thresh_mult", 24}, {"floor_shift", 4},
                     {"verify_a", 4},      {"verify_b", 4},    {"holdin_misses", 8},
                     {"bin_step", 36},     {"bin_count", 6},   {"code_blocks", 10},
                     {"holdin_shift", 4},  {"holdin_mult", 16}};
const Layout kDllCfg{{"pull_kp_shift", 5}, {"pull_ki_shift", 5}, {"track_kp_shift", 5},
                     {"track_ki_shift", 5}, {"pull_wide", 2},    {"settle_len", 8},
                     {"settle_thresh", 16},
                     {"aid_ratio", 24},    {"corr_shift", 4}};
const Layout kCarrierCfg{{"sweep_low", 32},      {"sweep_high", 32},     {"sweep_step", 24},
                         {"pull_k1", 16},        {"pull_k1_shift", 6},   {"pull_k2", 16},
                         {"pull_k2_shift", 6},   {"track_k1", 16},       {"track_k1_shift", 6},
                         {"track_k2", 16},       {"track_k2_shift", 6},  {"track_k3", 16},
                         {"track_k3_shift", 6},  {"arm_shift", 5},       {"arm_ref", 16},
                         {"coh_ref", 16},        {"agc_fast_shift", 5},  {"agc_slow_shift", 5},
                         {"prelock_len", 12},    {"verify_len", 16},     {"prelock_frac", 8},
                         {"lock_frac", 8},       {"falselock_frac", 8},  {"skip_len", 16},
                         {"settle_len", 16}};
const Layout kSymsyncCfg{{"hsym_rate", 32},     {"timing_kp_shift", 5}, {"timing_ki_shift", 5},
                         {"dttl_kp_shift", 5},  {"dttl_ki_shift", 5},   {"dttl_window", 2},
                         {"arm_shift", 4},      {"settle_len", 16},     {"settle_thresh", 16},
                         {"scan_len", 12},      {"notrans_len", 16},    {"lock_shift", 4},
                         {"lock_thresh", 16},   {"ambig_len", 12},      {"ambig_margin", 8},
                         {"amp_ref", 8},        {"amp_shift", 4}};

struct ConfigField {
  uint32_t address;
  const char* unit;
  const char* name;
  int shift;
  int width;
};

#define APD_FIELD_ENTRY(reg, unit, field, shift, width) {reg, #unit, #field, shift, width},
const ConfigField kConfigFields[] = {APD_CONFIG_FIELDS(APD_FIELD_ENTRY)};
#undef APD_FIELD_ENTRY

template <class Wide>
void copy_wide(Wide& target, const Bits& bits) {
  for (int index = 0; index < bits.words(); ++index) target[index] = bits.word(index);
}

template <class Wide>
Bits read_wide(const Wide& source, int width) {
  Bits bits(width);
  for (int index = 0; index < (width + 31) / 32; ++index) bits.set(32 * index, 32, source[index]);
  return bits;
}

class Bench {
 public:
  Bench(uint64_t seed)
      : dut_(std::make_unique<Vapd_hostif>()),
        apb_(*dut_, 8),
        sink_(*dut_, seed, 1.0),
        rng_(seed, "bench") {
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->chain_rst_n = 1;
    dut_->tick = 0;
    dut_->axis_tready = 0;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->chain_rst_n = 0;
    dut_->eval();
  }

  Vapd_hostif& dut() { return *dut_; }
  apd::AxisSink<Vapd_hostif>& sink() { return sink_; }
  apd::Rng& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }

  // CHAIN-SIDE STIMULUS
  int state = kStateIdle;
  uint16_t events = 0;
  bool dropout = false;
  bool timeout = false;
  bool notrans = false;
  bool symbol_valid = false;
  int symbol_value = 0;
  bool symbol_ignores_reset = false;  // drive symbols even while the chain is held
  bool tick = false;

  // Filled by the model of the stream
  bool model_stream = false;
  std::deque<uint8_t> model_fifo;
  std::vector<uint8_t> model_beats;
  uint64_t model_overflows = 0;
  uint64_t model_pushes = 0;

  uint64_t soft_reset_high_cycles = 0;
  uint64_t chain_low_cycles = 0;
  uint64_t irq_mismatches = 0;
  uint32_t irq_status_shadow = 0;
  bool check_irq = false;

  void hardware_reset(bool on) {
    dut_->rst_n = on ? 0 : 1;
    if (on) {
      sync_first_ = sync_second_ = 0;
      dut_->chain_rst_n = 0;
      apb_.abort();
      sink_.forget();
      model_fifo.clear();
    }
    dut_->eval();
  }

  void step() {
    drive();
    dut_->clk = 0;
    dut_->eval();

    // Outputs just before the edge
    const bool beat_offered = dut_->axis_tvalid != 0;
    const bool ready = dut_->axis_tready != 0;
    apb_done_ = apb_.sample();
    if (dut_->rst_n) sink_.sample(cycle_);
    if (dut_->hostif_top_soft_reset) ++soft_reset_high_cycles;
    if (!dut_->chain_rst_n) ++chain_low_cycles;
    if (model_stream && dut_->rst_n) model_cycle(beat_offered, ready);

    const bool request_before = dut_->rst_n && !dut_->hostif_top_soft_reset;
    dut_->clk = 1;
    dut_->eval();

    // Chain reset synchronizer of the top level
    if (request_before) {
      sync_second_ = sync_first_;
      sync_first_ = 1;
    }
    if (!(dut_->rst_n && !dut_->hostif_top_soft_reset)) sync_first_ = sync_second_ = 0;
    dut_->chain_rst_n = sync_second_;
    dut_->eval();
    ++cycle_;
    if (watchdog_.expired(cycle_)) {
      apd::Report::get().fail("watchdog expired at cycle %llu", (unsigned long long)cycle_);
      std::exit(apd::Report::get().finish());
    }
  }

  void run(int cycles) {
    for (int index = 0; index < cycles; ++index) step();
  }

  void reset() {
    hardware_reset(true);
    run(4);
    hardware_reset(false);
    run(6);
  }

  // APB
  uint32_t read(uint32_t address, bool* error = nullptr, uint32_t* waits = nullptr) {
    apb_.start_read(address);
    finish_transfer();
    if (error) *error = apb_.last().error;
    if (waits) *waits = apb_.last().wait_states;
    return apb_.last().data;
  }

  bool write(uint32_t address, uint32_t data, uint8_t strobe = 0xF) {
    apb_.start_write(address, data, strobe);
    finish_transfer();
    return apb_.last().error;
  }

  void start_write(uint32_t address, uint32_t data) { apb_.start_write(address, data); }
  void start_read(uint32_t address) { apb_.start_read(address); }
  bool transfer_done() const { return apb_done_; }
  bool apb_busy() const { return apb_.busy(); }
  const apd::ApbTransfer& last_transfer() const { return apb_.last(); }
  void finish_transfer() {
    do {
      step();
    } while (!apb_done_);
    CHECK(!apb_.last().timed_out, "APB transfer at 0x%03x completes", apb_.last().address);
  }

  void arm_watchdog(uint64_t cycles) { watchdog_.arm(cycle_ + cycles); }

 private:
  void drive() {
    apb_.drive();
    sink_.drive();
    const bool chain_up = dut_->chain_rst_n != 0;
    dut_->supervisor_hostif_status =
        chain_up ? static_cast<uint8_t>((state << 3) | (dropout << 2) | (timeout << 1) | notrans)
                 : 0;
    dut_->chain_hostif_events = chain_up ? events : 0;
    const bool symbol = symbol_valid && (chain_up || symbol_ignores_reset);
    dut_->symsync_hostif_symbol = symbol ? static_cast<uint8_t>(0x40 | (symbol_value & 0x3F)) : 0;
    dut_->tick = tick;
  }

  // Reference FIFO: a beat taken frees a place for a symbol in the same cycle.
  void model_cycle(bool offered, bool ready) {
    if (offered && ready && !model_fifo.empty()) {
      model_beats.push_back(model_fifo.front());
      model_fifo.pop_front();
    }
    // A soft reset keeps only a beat that stays on offer
    if (dut_->hostif_top_soft_reset) {
      const bool head_stays = offered && !ready && !model_fifo.empty();
      while (model_fifo.size() > (head_stays ? 1u : 0u)) model_fifo.pop_back();
    }
    const bool chain_up = dut_->chain_rst_n != 0;
    const bool arrives = symbol_valid && chain_up && chain_was_up_ && state == kStateDataValid &&
                         !dut_->hostif_top_soft_reset;
    chain_was_up_ = chain_up;
    if (arrives) {
      const uint8_t value = static_cast<uint8_t>(static_cast<int8_t>((symbol_value & 0x3F) << 2) >> 2);
      if (model_fifo.size() < APD_FIFO_DEPTH) {
        model_fifo.push_back(value);
        ++model_pushes;
      } else {
        ++model_overflows;
      }
    }
  }

  std::unique_ptr<Vapd_hostif> dut_;
  apd::ApbMaster<Vapd_hostif> apb_;
  apd::AxisSink<Vapd_hostif> sink_;
  apd::Rng rng_;
  apd::Watchdog watchdog_{kWatchdogCycles};
  uint64_t cycle_ = 0;
  uint8_t sync_first_ = 0;
  uint8_t sync_second_ = 0;
  bool apb_done_ = false;
  bool chain_was_up_ = false;
};

bool is_mapped(uint32_t address) {
  address &= ~3u;
  for (const auto& reg : kConfig)
    if (address == reg.address || address == reg.address + APD_ACTIVE_OFFSET) return true;
  for (uint32_t reg : kStatus)
    if (address == reg) return true;
  for (uint32_t reg : kReadOnly)
    if (address == reg) return true;
  return address == APD_CTRL || address == APD_APPLY || address == APD_IRQ_STATUS ||
         address == APD_IRQ_ENABLE;
}

uint32_t strobe_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane)
    if (strobe & (1 << lane)) mask |= 0xFFu << (8 * lane);
  return mask;
}

size_t config_index(uint32_t address) {
  size_t index = 0;
  while (kConfig[index].address != address) ++index;
  return index;
}

uint64_t draw_between(apd::Rng& rng, uint64_t low, uint64_t high) {
  return low + rng.next() % (high - low + 1);
}

// Replaces the fields with apply limits by random values inside the limits
void make_legal(std::vector<uint32_t>& values, apd::Rng& rng) {
  uint32_t& agc = values[config_index(APD_FE_AGC)];
  agc = (agc & ~(APD_FE_AGC_AGC_REF_MASK | APD_FE_AGC_AGC_SHIFT_MASK)) |
        APD_SET(APD_FE_AGC_AGC_REF, draw_between(rng, APD_LIMIT_AGC_REF_MIN, APD_LIMIT_AGC_REF_MAX)) |
        APD_SET(APD_FE_AGC_AGC_SHIFT, draw_between(rng, APD_LIMIT_AGC_SHIFT_MIN, APD_LIMIT_AGC_SHIFT_MAX));
  const uint64_t chip_rate = draw_between(rng, APD_LIMIT_CHIP_RATE_MIN, APD_LIMIT_CHIP_RATE_MAX);
  values[config_index(APD_CG_CHIP_RATE_LO)] = static_cast<uint32_t>(chip_rate);
  values[config_index(APD_CG_CHIP_RATE_HI)] = static_cast<uint32_t>(chip_rate >> 32);
  values[config_index(APD_SS_HSYM_RATE)] =
      static_cast<uint32_t>(draw_between(rng, APD_LIMIT_HSYM_RATE_MIN, APD_LIMIT_HSYM_RATE_MAX));
  values[config_index(APD_CR_SWEEP_STEP)] =
      static_cast<uint32_t>(draw_between(rng, APD_LIMIT_SWEEP_STEP_MIN, APD_LIMIT_SWEEP_STEP_MAX));
  const int32_t low = static_cast<int32_t>(rng.next());
  const int32_t high = static_cast<int32_t>(rng.next());
  values[config_index(APD_CR_SWEEP_LOW)] = static_cast<uint32_t>(std::min(low, high));
  values[config_index(APD_CR_SWEEP_HIGH)] =
      static_cast<uint32_t>(low == high ? low + 1 : std::max(low, high));
  if (low == high && low == INT32_MAX) values[config_index(APD_CR_SWEEP_LOW)] = INT32_MAX - 1;
}

// TESTS
void test_reset_values(Bench& bench) {
  bool error = false;
  CHECK_EQ(bench.read(APD_ID, &error), 0x41504431u, "ID");
  CHECK(!error, "ID reads without error");
  CHECK_EQ(bench.read(APD_CTRL), 0u, "CTRL after reset");
  CHECK_EQ(bench.read(APD_IRQ_STATUS), 0u, "IRQ_STATUS after reset");
  CHECK_EQ(bench.read(APD_IRQ_ENABLE), 0u, "IRQ_ENABLE after reset");
  CHECK_EQ(bench.read(APD_RX_STATE), 0u, "RX_STATE after reset");
  CHECK_EQ(bench.read(APD_FIFO_STATUS), 0u, "FIFO_STATUS after reset");
  CHECK_EQ(bench.read(APD_SYMBOL_COUNT), 0u, "SYMBOL_COUNT after reset");
  CHECK_EQ(bench.read(APD_OVERFLOW_COUNT), 0u, "OVERFLOW_COUNT after reset");
  CHECK_EQ(bench.read(APD_DROPOUT_COUNT), 0u, "DROPOUT_COUNT after reset");
  for (const auto& reg : kConfig) {
    const uint32_t shadow = bench.read(reg.address, &error);
    CHECK(!error && shadow == reg.reset, "%s shadow reset 0x%08x, expected 0x%08x", reg.name, shadow,
          reg.reset);
    const uint32_t active = bench.read(reg.address + APD_ACTIVE_OFFSET, &error);
    CHECK(!error && active == reg.reset, "%s active reset 0x%08x, expected 0x%08x", reg.name, active,
          reg.reset);
  }
  for (uint32_t reg : kStatus) CHECK_EQ(bench.read(reg), 0u, "status snapshot before the first one");

  const Bits cfg = read_wide(bench.dut().hostif_supervisor_cfg, kSupervisorCfg.width());
  CHECK_EQ(cfg.get(kSupervisorCfg.lsb("eval_len"), 16),
           APD_GET(APD_SUP_DROPOUT_RESET, APD_SUP_DROPOUT_EVAL_LEN), "eval_len at the port");
  CHECK_EQ(cfg.get(kSupervisorCfg.lsb("timeout_sweep"), 16),
           APD_GET(APD_SUP_TIMEOUT1_RESET, APD_SUP_TIMEOUT1_TIMEOUT_SWEEP), "timeout_sweep at the port");
  CHECK_EQ(bench.dut().hostif_supervisor_ctrl, 0u, "enable low after reset");

  // The reset set is the acquisition design point: 80 MHz IF, 3.08 Mchip/s, 216 ksym/s and a sweep
  // across +-60 kHz at the carrier NCO
  const double clock = 1e9 / 3.0;
  const double baseband = clock / 16.0;
  auto reset_of = [](uint32_t address) { return kConfig[config_index(address)].reset; };
  const double if_hz = reset_of(APD_FE_IF_WORD) * clock / 4294967296.0;
  const double chip_rate = (static_cast<double>(reset_of(APD_CG_CHIP_RATE_HI)) * 4294967296.0 +
                            reset_of(APD_CG_CHIP_RATE_LO)) *
                           baseband / 2.0 / 281474976710656.0;
  const double symbol_rate = reset_of(APD_SS_HSYM_RATE) * baseband / 2.0 / 4294967296.0;
  const double sweep_low = static_cast<int32_t>(reset_of(APD_CR_SWEEP_LOW)) * clock / 4294967296.0;
  const double sweep_high = static_cast<int32_t>(reset_of(APD_CR_SWEEP_HIGH)) * clock / 4294967296.0;
  CHECK(std::fabs(if_hz - 80e6) < 0.1, "IF word at reset gives %.3f Hz", if_hz);
  CHECK(std::fabs(chip_rate - 3.08e6) < 0.01, "chip rate at reset %.4f chip/s", chip_rate);
  CHECK(std::fabs(symbol_rate - 216e3) < 0.01, "symbol rate at reset %.4f sym/s", symbol_rate);
  CHECK(std::fabs(sweep_low + 60e3) < 1.0 && std::fabs(sweep_high - 60e3) < 1.0,
        "sweep at reset %.1f to %.1f Hz", sweep_low, sweep_high);
  CHECK_EQ(APD_GET(reset_of(APD_CG_PERIOD), APD_CG_PERIOD_PERIOD), 1023u, "1023-chip code at reset");
  CHECK_EQ(APD_GET(reset_of(APD_CG_CODE), APD_CG_CODE_GOLD), 1u, "Gold code at reset");
  CHECK_EQ(APD_GET(reset_of(APD_SUP_REACQ), APD_SUP_REACQ_REACQ_ENABLE), 0u,
           "fast reacquisition off at reset");
}

// Every register field against its struct field at the configuration ports
int check_config_ports(Bench& bench, const std::vector<uint32_t>& active, const char* what) {
  auto& dut = bench.dut();
  const Bits frontend = read_wide(dut.hostif_frontend_cfg, kFrontendCfg.width());
  const Bits codegen = read_wide(dut.hostif_codegen_cfg, kCodegenCfg.width());
  const Bits acq = read_wide(dut.hostif_acq_cfg, kAcqCfg.width());
  const Bits dll = read_wide(dut.hostif_dll_cfg, kDllCfg.width());
  const Bits carrier = read_wide(dut.hostif_carrier_cfg, kCarrierCfg.width());
  const Bits symsync = read_wide(dut.hostif_symsync_cfg, kSymsyncCfg.width());
  const Bits supervisor = read_wide(dut.hostif_supervisor_cfg, kSupervisorCfg.width());
  Bits reacq(kReacqCfg.width());
  reacq.set(0, kReacqCfg.width(), dut.hostif_supervisor_reacq_cfg);
  int wrong = 0;
  for (const auto& field : kConfigFields) {
    size_t index = 0;
    while (kConfig[index].address != field.address) ++index;
    const uint64_t value = (active[index] >> field.shift) & ((1ull << field.width) - 1);

    std::string name = field.name;
    int offset = 0;
    if (name.size() > 3 && (name.substr(name.size() - 3) == "_lo" || name.substr(name.size() - 3) == "_hi")) {
      offset = name.substr(name.size() - 3) == "_hi" ? 32 : 0;
      name = name.substr(0, name.size() - 3);
    }
    std::string unit = field.unit;
    if (name == "reacq_enable" || name == "reacq_window" || name == "timeout_reacq") {
      unit = "reacq";
      if (name != "timeout_reacq") name = name.substr(6);
    }
    const Bits* bits = nullptr;
    const Layout* layout = nullptr;
    if (unit == "frontend") bits = &frontend, layout = &kFrontendCfg;
    if (unit == "codegen") bits = &codegen, layout = &kCodegenCfg;
    if (unit == "acq") bits = &acq, layout = &kAcqCfg;
    if (unit == "dll") bits = &dll, layout = &kDllCfg;
    if (unit == "carrier") bits = &carrier, layout = &kCarrierCfg;
    if (unit == "symsync") bits = &symsync, layout = &kSymsyncCfg;
    if (unit == "supervisor") bits = &supervisor, layout = &kSupervisorCfg;
    if (unit == "reacq") bits = &reacq, layout = &kReacqCfg;
    if (!layout) {
      apd::Report::get().fail("%s: unknown unit %s", what, field.unit);
      ++wrong;
      continue;
    }
    const uint64_t port = bits->get(layout->lsb(name) + offset, field.width);
    if (!CHECK(port == value, "%s: %s.%s at the port 0x%llx, register 0x%llx", what, field.unit,
               field.name, (unsigned long long)port, (unsigned long long)value))
      ++wrong;
  }
  return wrong;
}

void test_config_ports(Bench& bench) {
  auto& rng = bench.rng();
  std::vector<uint32_t> active;
  for (const auto& reg : kConfig) active.push_back(reg.reset);
  CHECK(check_config_ports(bench, active, "reset") == 0, "reset values at the ports");

  // Random values in all fields, so a field wired to another one shows up
  for (int round = 0; round < 4; ++round) {
    for (size_t index = 0; index < std::size(kConfig); ++index)
      active[index] = static_cast<uint32_t>(rng.next()) & kConfig[index].writable;
    make_legal(active, rng);
    for (size_t index = 0; index < std::size(kConfig); ++index)
      bench.write(kConfig[index].address, active[index]);
    bench.write(APD_APPLY, 1);
    bench.step();
    CHECK(check_config_ports(bench, active, "random apply") == 0, "random apply %d at the ports",
          round);
  }
}

void test_register_access(Bench& bench) {
  auto& rng = bench.rng();
  std::vector<uint32_t> shadow;
  for (const auto& reg : kConfig) shadow.push_back(reg.reset);

  // Random writes with random strobes, each read back
  for (int round = 0; round < 600; ++round) {
    const size_t index = rng.below(std::size(kConfig));
    const auto& reg = kConfig[index];
    const uint32_t data = static_cast<uint32_t>(rng.next());
    const uint8_t strobe = static_cast<uint8_t>(rng.below(16));
    const uint32_t byte_offset = static_cast<uint32_t>(rng.below(4));
    CHECK(!bench.write(reg.address + byte_offset, data, strobe), "%s write accepted", reg.name);
    const uint32_t lanes = strobe_mask(strobe) & reg.writable;
    shadow[index] = (shadow[index] & ~lanes) | (data & lanes);
    CHECK_EQ(bench.read(reg.address), shadow[index], reg.name);
  }
  for (size_t index = 0; index < std::size(kConfig); ++index) {
    CHECK_EQ(bench.read(kConfig[index].address), shadow[index], "shadow after the random writes");
    CHECK_EQ(bench.read(kConfig[index].address + APD_ACTIVE_OFFSET), kConfig[index].reset,
             "active set untouched without apply");
  }

  // Unmapped addresses
  int unmapped = 0;
  for (int round = 0; round < 400; ++round) {
    const uint32_t address = static_cast<uint32_t>(rng.below(0x1000));
    if (is_mapped(address)) continue;
    ++unmapped;
    bool error = false;
    const uint32_t data = bench.read(address, &error);
    CHECK(error && data == 0, "read of unmapped 0x%03x gives PSLVERR and zero", address);
    CHECK(bench.write(address, 0xFFFFFFFFu), "write to unmapped 0x%03x gives PSLVERR", address);
  }
  CHECK(unmapped > 200, "enough unmapped addresses tried (%d)", unmapped);

  // Writes to read-only registers change nothing
  for (uint32_t reg : kReadOnly) {
    const uint32_t before = bench.read(reg);
    CHECK(bench.write(reg, ~before), "write to read-only 0x%03x gives PSLVERR", reg);
    CHECK_EQ(bench.read(reg), before, "read-only register unchanged");
  }
  for (uint32_t reg : kStatus) CHECK(bench.write(reg, 0x12345678u), "write to status 0x%03x fails", reg);
  for (size_t index = 0; index < std::size(kConfig); ++index) {
    const uint32_t address = kConfig[index].address + APD_ACTIVE_OFFSET;
    CHECK(bench.write(address, ~kConfig[index].reset), "write to active 0x%03x gives PSLVERR", address);
    CHECK_EQ(bench.read(address), kConfig[index].reset, "active register unchanged");
  }

  // APPLY reads zero, and a write with no strobe is harmless
  bool error = true;
  CHECK(bench.read(APD_APPLY, &error) == 0 && !error, "APPLY reads zero without error");
  CHECK(!bench.write(kConfig[0].address, ~shadow[0], 0x0), "write with no strobe accepted");
  CHECK_EQ(bench.read(kConfig[0].address), shadow[0], "write with no strobe changes nothing");
}

void apply_expect(Bench& bench, bool accepted, const std::vector<uint32_t>& shadow,
                  const std::vector<uint32_t>& active_before, const char* what) {
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
  CHECK(!bench.write(APD_APPLY, 1), "%s: apply write accepted on the bus", what);
  const uint32_t status = bench.read(APD_IRQ_STATUS);
  CHECK(((status & APD_IRQ_APPLY_ERROR) != 0) == !accepted, "%s: APPLY_ERROR %s", what,
        accepted ? "clear" : "set");
  for (size_t index = 0; index < std::size(kConfig); ++index) {
    const uint32_t expected = accepted ? shadow[index] : active_before[index];
    const uint32_t active = bench.read(kConfig[index].address + APD_ACTIVE_OFFSET);
    CHECK(active == expected, "%s: %s active 0x%08x, expected 0x%08x", what, kConfig[index].name,
          active, expected);
  }
}

void test_apply(Bench& bench) {
  auto& rng = bench.rng();
  std::vector<uint32_t> shadow;
  std::vector<uint32_t> active;
  for (const auto& reg : kConfig) {
    shadow.push_back(reg.reset);
    active.push_back(reg.reset);
  }

  // An apply in IDLE takes everything
  bench.state = kStateIdle;
  for (size_t index = 0; index < std::size(kConfig); ++index)
    shadow[index] = static_cast<uint32_t>(rng.next()) & kConfig[index].writable;
  make_legal(shadow, rng);
  for (size_t index = 0; index < std::size(kConfig); ++index)
    bench.write(kConfig[index].address, shadow[index]);
  apply_expect(bench, true, shadow, active, "apply in IDLE");
  active = shadow;

  const Bits cfg = read_wide(bench.dut().hostif_supervisor_cfg, kSupervisorCfg.width());
  uint32_t dropout_reg = 0;
  for (size_t index = 0; index < std::size(kConfig); ++index)
    if (kConfig[index].address == APD_SUP_DROPOUT) dropout_reg = shadow[index];
  CHECK_EQ(cfg.get(kSupervisorCfg.lsb("eval_len"), 16), APD_GET(dropout_reg, APD_SUP_DROPOUT_EVAL_LEN),
           "applied eval_len at the port");
  CHECK_EQ(cfg.get(kSupervisorCfg.lsb("dropout_count"), 8),
           APD_GET(dropout_reg, APD_SUP_DROPOUT_DROPOUT_COUNT), "applied dropout_count at the port");

  // Outside IDLE a structural change refuses the whole apply, run-time changes included
  size_t runtime_index = 0;
  while (kConfig[runtime_index].structural != 0) ++runtime_index;
  for (int state = 1; state <= kStateDataValid; ++state) {
    bench.state = state;
    for (size_t index = 0; index < std::size(kConfig); ++index) {
      if (kConfig[index].structural == 0) continue;
      const uint32_t structural = kConfig[index].structural;
      uint32_t changed = shadow[index] ^ (structural & static_cast<uint32_t>(rng.next()));
      if (changed == shadow[index]) changed ^= structural & (~structural + 1);  // lowest bit
      shadow[index] = changed;
      bench.write(kConfig[index].address, changed);
      shadow[runtime_index] ^= kConfig[runtime_index].writable & static_cast<uint32_t>(rng.next());
      bench.write(kConfig[runtime_index].address, shadow[runtime_index]);
      char what[96];
      std::snprintf(what, sizeof what, "structural %s in state %d", kConfig[index].name, state);
      apply_expect(bench, false, shadow, active, what);

      // Put the structural field back, so the run-time change alone is accepted
      shadow[index] = active[index];
      bench.write(kConfig[index].address, shadow[index]);
      std::snprintf(what, sizeof what, "run-time %s in state %d", kConfig[runtime_index].name, state);
      apply_expect(bench, true, shadow, active, what);
      active = shadow;
    }
  }

  // Back in IDLE the structural change goes through
  bench.state = kStateIdle;
  const std::vector<uint32_t> before = shadow;
  for (size_t index = 0; index < std::size(kConfig); ++index)
    if (kConfig[index].structural != 0) shadow[index] ^= kConfig[index].structural;
  std::vector<uint32_t> legal = shadow;
  make_legal(legal, rng);
  for (uint32_t address : {APD_CG_CHIP_RATE_LO, APD_CG_CHIP_RATE_HI, APD_SS_HSYM_RATE})
    shadow[config_index(address)] = legal[config_index(address)];
  for (size_t index = 0; index < std::size(kConfig); ++index)
    if (shadow[index] != before[index]) bench.write(kConfig[index].address, shadow[index]);
  apply_expect(bench, true, shadow, active, "structural apply in IDLE");
}

// Run-time fields are taken in every state, in mid-dwell as much as anywhere, and reach the
// configuration ports in the cycle after the apply.
void test_apply_runtime(Bench& bench) {
  auto& rng = bench.rng();
  std::vector<uint32_t> active;
  for (const auto& reg : kConfig) active.push_back(reg.reset);
  for (int state = 0; state <= kStateDataValid; ++state) {
    bench.state = state;
    bench.run(3);
    for (size_t index = 0; index < std::size(kConfig); ++index) {
      const uint32_t runtime = kConfig[index].writable & ~kConfig[index].structural;
      if (runtime == 0) continue;
      active[index] = (active[index] & ~runtime) | (static_cast<uint32_t>(rng.next()) & runtime);
    }
    std::vector<uint32_t> legal = active;
    make_legal(legal, rng);
    for (uint32_t address : {APD_FE_AGC, APD_CR_SWEEP_LOW, APD_CR_SWEEP_HIGH, APD_CR_SWEEP_STEP})
      active[config_index(address)] = legal[config_index(address)];
    for (size_t index = 0; index < std::size(kConfig); ++index) {
      if ((kConfig[index].writable & ~kConfig[index].structural) == 0) continue;
      bench.write(kConfig[index].address, active[index]);
    }
    bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
    CHECK(!bench.write(APD_APPLY, 1), "state %d: apply accepted on the bus", state);
    CHECK(check_config_ports(bench, active, "run-time apply") == 0,
          "state %d: every run-time field at the ports after the apply", state);
    CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_APPLY_ERROR) == 0, "state %d: no apply error", state);
    for (size_t index = 0; index < std::size(kConfig); ++index) {
      const uint32_t value = bench.read(kConfig[index].address + APD_ACTIVE_OFFSET);
      CHECK(value == active[index], "state %d: %s active 0x%08x, expected 0x%08x", state,
            kConfig[index].name, value, active[index]);
    }
  }
}

// Each apply limit: the values just outside are refused whole in IDLE and in a tracking state,
// the limits themselves are accepted.
void test_apply_limits(Bench& bench) {
  std::vector<uint32_t> shadow;
  for (const auto& reg : kConfig) shadow.push_back(reg.reset);
  std::vector<uint32_t> active = shadow;

  // Writes a candidate over the accepted set, applies, and restores the shadow when refused
  auto attempt = [&](const std::vector<std::pair<uint32_t, uint32_t>>& writes, bool accepted,
                     const char* what) {
    std::vector<uint32_t> trial = active;
    for (const auto& write : writes) {
      trial[config_index(write.first)] = write.second;
      bench.write(write.first, write.second);
    }
    apply_expect(bench, accepted, trial, active, what);
    if (accepted) {
      active = trial;
    } else {
      for (const auto& write : writes) bench.write(write.first, active[config_index(write.first)]);
    }
  };
  auto agc = [&](uint64_t ref, uint64_t shift) {
    const uint32_t base = active[config_index(APD_FE_AGC)] &
                          ~(APD_FE_AGC_AGC_REF_MASK | APD_FE_AGC_AGC_SHIFT_MASK);
    return std::make_pair(APD_FE_AGC, base | APD_SET(APD_FE_AGC_AGC_REF, ref) |
                                          APD_SET(APD_FE_AGC_AGC_SHIFT, shift));
  };
  auto chip_rate = [](uint64_t rate) {
    return std::vector<std::pair<uint32_t, uint32_t>>{
        {APD_CG_CHIP_RATE_LO, static_cast<uint32_t>(rate)},
        {APD_CG_CHIP_RATE_HI, static_cast<uint32_t>(rate >> 32)}};
  };
  const uint64_t shift = APD_GET(APD_FE_AGC_RESET, APD_FE_AGC_AGC_SHIFT);
  const uint64_t ref = APD_GET(APD_FE_AGC_RESET, APD_FE_AGC_AGC_REF);

  for (int state : {kStateIdle, static_cast<int>(APD_STATE_CARRIER_TRACK)}) {
    bench.state = state;
    char what[96];
    auto label = [&](const char* text) {
      std::snprintf(what, sizeof what, "%s in state %d", text, state);
      return what;
    };
    attempt({agc(APD_LIMIT_AGC_REF_MIN - 1, shift)}, false, label("agc_ref below"));
    attempt({agc(APD_LIMIT_AGC_REF_MAX + 1, shift)}, false, label("agc_ref above"));
    attempt({agc(APD_LIMIT_AGC_REF_MIN, shift)}, true, label("agc_ref minimum"));
    attempt({agc(APD_LIMIT_AGC_REF_MAX, shift)}, true, label("agc_ref maximum"));
    attempt({agc(ref, APD_LIMIT_AGC_SHIFT_MIN - 1)}, false, label("agc_shift below"));
    attempt({agc(ref, APD_LIMIT_AGC_SHIFT_MIN)}, true, label("agc_shift minimum"));
    attempt({agc(ref, APD_LIMIT_AGC_SHIFT_MAX)}, true, label("agc_shift maximum"));
    attempt({{APD_CR_SWEEP_STEP, 0}}, false, label("sweep_step zero"));
    attempt({{APD_CR_SWEEP_STEP, static_cast<uint32_t>(APD_LIMIT_SWEEP_STEP_MIN)}}, true,
            label("sweep_step minimum"));
    attempt({{APD_CR_SWEEP_STEP, static_cast<uint32_t>(APD_LIMIT_SWEEP_STEP_MAX)}}, true,
            label("sweep_step maximum"));
    attempt({{APD_CR_SWEEP_LOW, 500}, {APD_CR_SWEEP_HIGH, 500}}, false, label("sweep equal"));
    attempt({{APD_CR_SWEEP_LOW, 0xFFFFFF00u}, {APD_CR_SWEEP_HIGH, 0xFFFFFE00u}}, false,
            label("sweep reversed"));
    attempt({{APD_CR_SWEEP_LOW, 0x7FFFFFFEu}, {APD_CR_SWEEP_HIGH, 0x7FFFFFFFu}}, true,
            label("sweep one apart"));
    attempt({{APD_CR_SWEEP_LOW, 0x80000000u}, {APD_CR_SWEEP_HIGH, 0x00000001u}}, true,
            label("sweep across zero"));
  }

  // Structural fields with limits, in IDLE
  bench.state = kStateIdle;
  attempt(chip_rate(APD_LIMIT_CHIP_RATE_MIN - 1), false, "chip_rate below");
  attempt(chip_rate(APD_LIMIT_CHIP_RATE_MAX + 1), false, "chip_rate above");
  attempt(chip_rate(APD_LIMIT_CHIP_RATE_MIN), true, "chip_rate minimum");
  attempt(chip_rate(APD_LIMIT_CHIP_RATE_MAX), true, "chip_rate maximum");
  attempt({{APD_SS_HSYM_RATE, static_cast<uint32_t>(APD_LIMIT_HSYM_RATE_MIN - 1)}}, false,
          "hsym_rate below");
  attempt({{APD_SS_HSYM_RATE, static_cast<uint32_t>(APD_LIMIT_HSYM_RATE_MAX + 1)}}, false,
          "hsym_rate above");
  attempt({{APD_SS_HSYM_RATE, static_cast<uint32_t>(APD_LIMIT_HSYM_RATE_MIN)}}, true,
          "hsym_rate minimum");
  attempt({{APD_SS_HSYM_RATE, static_cast<uint32_t>(APD_LIMIT_HSYM_RATE_MAX)}}, true,
          "hsym_rate maximum");

  // A legal run-time change rides with an illegal one and is refused with it
  attempt({agc(APD_LIMIT_AGC_REF_MAX + 1, shift), {APD_FE_SETTLE, 0x777}}, false,
          "legal field beside an illegal one");
}

void test_stream(Bench& bench) {
  auto& rng = bench.rng();
  auto& sink = bench.sink();
  bench.model_stream = true;
  bench.state = kStateDataValid;

  // Symbols outside DATA_VALID are ignored
  bench.state = APD_STATE_SYMBOL_SYNC;
  for (int index = 0; index < 20; ++index) {
    bench.symbol_valid = true;
    bench.symbol_value = index;
    bench.step();
  }
  bench.symbol_valid = false;
  bench.run(4);
  CHECK(sink.beats().empty(), "no beat outside DATA_VALID");
  bench.state = kStateDataValid;

  // Random traffic and backpressure, then a stalled burst to overflow, then a drain
  struct Phase {
    double arrival;
    double ready;
    int cycles;
  };
  const Phase phases[] = {{0.2, 1.0, 3000}, {0.3, 0.5, 4000}, {0.5, 0.3, 4000},
                          {0.9, 0.0, 200},  {0.8, 0.9, 2000}, {0.0, 0.4, 500}};
  for (const auto& phase : phases) {
    sink.set_ready_probability(phase.ready);
    sink.stall(phase.ready == 0.0);
    for (int index = 0; index < phase.cycles; ++index) {
      bench.symbol_valid = rng.chance(phase.arrival);
      bench.symbol_value = static_cast<int>(rng.below(64));
      bench.step();
    }
    bench.symbol_valid = false;
  }
  sink.stall(false);
  sink.set_ready_probability(1.0);
  bench.run(40);

  CHECK(bench.model_overflows > 0, "overflow exercised (%llu drops)",
        (unsigned long long)bench.model_overflows);
  CHECK(sink.beats() == bench.model_beats, "beats match the reference FIFO (%zu beats, %zu expected)",
        sink.beats().size(), bench.model_beats.size());
  CHECK_EQ(sink.valid_dropped(), 0u, "tvalid never withdrawn");
  CHECK_EQ(sink.data_changed(), 0u, "tdata held while stalled");
  CHECK_EQ(bench.read(APD_OVERFLOW_COUNT), bench.model_overflows, "OVERFLOW_COUNT");
  CHECK_EQ(bench.read(APD_SYMBOL_COUNT), bench.model_pushes, "SYMBOL_COUNT");
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_OVERFLOW) != 0, "OVERFLOW cause set");
  CHECK_EQ(bench.read(APD_FIFO_STATUS), 0u, "FIFO drained");

  // Counter clear
  bench.write(APD_CTRL, APD_CTRL_COUNT_CLEAR_MASK);
  CHECK_EQ(bench.read(APD_SYMBOL_COUNT), 0u, "SYMBOL_COUNT cleared");
  CHECK_EQ(bench.read(APD_OVERFLOW_COUNT), 0u, "OVERFLOW_COUNT cleared");
}

void test_stream_soft_reset(Bench& bench) {
  auto& rng = bench.rng();
  auto& sink = bench.sink();
  bench.model_stream = true;
  bench.state = kStateDataValid;
  bench.write(APD_CTRL, APD_CTRL_ENABLE_MASK);
  sink.set_ready_probability(0.4);
  int resets = 0;
  for (int index = 0; index < 20000; ++index) {
    bench.symbol_valid = rng.chance(0.5);
    bench.symbol_value = static_cast<int>(rng.below(64));
    if (!bench.apb_busy() && rng.chance(0.004)) {
      bench.start_write(APD_CTRL, APD_CTRL_ENABLE_MASK | APD_CTRL_SOFT_RESET_MASK);
      ++resets;
    }
    bench.step();
  }
  bench.symbol_valid = false;
  sink.set_ready_probability(1.0);
  bench.run(60);
  CHECK(resets > 20, "soft resets under traffic (%d)", resets);
  CHECK(sink.beats() == bench.model_beats, "beats match the reference FIFO (%zu beats, %zu expected)",
        sink.beats().size(), bench.model_beats.size());
  CHECK_EQ(sink.valid_dropped(), 0u, "tvalid never withdrawn");
  CHECK_EQ(sink.data_changed(), 0u, "tdata held while stalled");
}

void test_soft_reset(Bench& bench) {
  auto& sink = bench.sink();
  bench.write(APD_IRQ_ENABLE, APD_IRQ_ALL);
  bench.write(APD_CTRL, APD_CTRL_ENABLE_MASK);
  bench.write(APD_FE_SETTLE, 0x1234);
  bench.state = kStateDataValid;
  bench.events = 1u << kEventPnLock;
  bench.run(4);
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);

  // Ten symbols waiting behind a stalled sink
  sink.stall(true);
  for (int index = 0; index < 10; ++index) {
    bench.symbol_valid = true;
    bench.symbol_value = index + 1;
    bench.step();
  }
  bench.symbol_valid = false;
  bench.run(2);
  const uint8_t offered = bench.dut().axis_tdata;
  CHECK(bench.dut().axis_tvalid && offered == 1, "first symbol on offer before the soft reset");

  // Soft reset with the beat on offer, and symbols still arriving
  bench.soft_reset_high_cycles = 0;
  bench.chain_low_cycles = 0;
  bench.start_write(APD_CTRL, APD_CTRL_ENABLE_MASK | APD_CTRL_SOFT_RESET_MASK);
  bench.finish_transfer();
  CHECK(bench.dut().hostif_top_soft_reset, "soft reset raised the cycle after the write");

  // The supervisor restarts in IDLE, and symbols keep coming while the chain is held
  bench.state = kStateIdle;
  bench.symbol_ignores_reset = true;
  bench.symbol_valid = true;
  bool busy_seen = false;
  for (int index = 0; index < 30; ++index) {
    bench.symbol_value = 40 + index;
    if (index == 3) busy_seen = (bench.read(APD_CTRL) & APD_CTRL_SOFT_RESET_MASK) != 0;
    CHECK(bench.dut().axis_tvalid && bench.dut().axis_tdata == offered,
          "beat held during soft reset (cycle %d)", index);
    bench.step();
  }
  bench.symbol_valid = false;
  bench.symbol_ignores_reset = false;
  CHECK(busy_seen, "CTRL.SOFT_RESET reads 1 while the chain is held");
  CHECK_EQ(bench.soft_reset_high_cycles, APD_SOFT_RESET_CYCLES, "soft reset length");
  CHECK_EQ(bench.chain_low_cycles, APD_SOFT_RESET_CYCLES + 2, "chain reset length");

  // The chain is back: an access in its first cycle, then the registers are intact
  CHECK_EQ(bench.read(APD_CTRL), APD_CTRL_ENABLE_MASK, "CTRL after soft reset");
  CHECK_EQ(bench.read(APD_FE_SETTLE), 0x1234u, "shadow kept through soft reset");
  CHECK_EQ(bench.read(APD_IRQ_ENABLE), APD_IRQ_ALL, "IRQ_ENABLE kept");
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_PN_LOCK) == 0, "lock loss by soft reset is no cause");
  CHECK_EQ(bench.read(APD_FIFO_STATUS), APD_FIFO_STATUS_OFFERED_MASK | 1u, "only the offered beat kept");

  sink.clear();
  bench.model_beats.clear();
  sink.stall(false);
  bench.run(20);
  CHECK(sink.beats().size() == 1 && sink.beats()[0] == offered, "exactly the held beat delivered");
  CHECK(!bench.dut().axis_tvalid, "nothing else on offer");
  CHECK_EQ(sink.valid_dropped(), 0u, "tvalid never withdrawn");

  // Soft reset with an empty FIFO, written again while CTRL.SOFT_RESET still reads 1
  bench.soft_reset_high_cycles = 0;
  bench.chain_low_cycles = 0;
  bench.write(APD_CTRL, APD_CTRL_ENABLE_MASK | APD_CTRL_SOFT_RESET_MASK);
  bench.run(5);
  bench.write(APD_CTRL, APD_CTRL_ENABLE_MASK | APD_CTRL_SOFT_RESET_MASK);
  while (bench.dut().hostif_top_soft_reset) bench.step();
  bench.write(APD_CTRL, APD_CTRL_ENABLE_MASK | APD_CTRL_SOFT_RESET_MASK);
  CHECK(!bench.dut().hostif_top_soft_reset, "write in the tail of the chain reset ignored");
  while (!bench.dut().chain_rst_n) bench.step();
  bench.run(4);
  CHECK_EQ(bench.soft_reset_high_cycles, APD_SOFT_RESET_CYCLES, "writes during a soft reset ignored");
  CHECK_EQ(bench.chain_low_cycles, APD_SOFT_RESET_CYCLES + 2, "chain held once");

  // An access in the first cycle after the chain is released
  bench.write(APD_CTRL, APD_CTRL_ENABLE_MASK | APD_CTRL_SOFT_RESET_MASK);
  while (!bench.dut().chain_rst_n) bench.step();
  uint32_t waits = 9;
  bool error = true;
  const uint32_t id = bench.read(APD_ID, &error, &waits);
  CHECK(id == 0x41504431u && !error && waits == 0, "access at chain release: id 0x%08x waits %u", id,
        waits);
}

void check_cause(Bench& bench, uint32_t cause, const char* what) {
  bench.run(2);
  const uint32_t status = bench.read(APD_IRQ_STATUS);
  CHECK((status & cause) != 0, "%s sets its cause (IRQ_STATUS 0x%03x)", what, status);
  CHECK(bench.dut().irq, "%s raises irq", what);
  bench.write(APD_IRQ_STATUS, cause);
  CHECK((bench.read(APD_IRQ_STATUS) & cause) == 0, "%s cleared by W1C", what);
}

void test_interrupt(Bench& bench) {
  bench.write(APD_IRQ_ENABLE, APD_IRQ_ALL);
  bench.run(4);
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
  CHECK(!bench.dut().irq, "irq low with no cause");

  bench.events = 1u << kEventPnLock;
  check_cause(bench, APD_IRQ_PN_LOCK, "PN lock rise");
  bench.events = 0;
  check_cause(bench, APD_IRQ_PN_LOCK, "PN lock fall");
  bench.events = 1u << kEventCarrierLock;
  check_cause(bench, APD_IRQ_CARRIER_LOCK, "carrier lock rise");
  bench.events = (1u << kEventCarrierLock) | (1u << kEventSymbolLock);
  check_cause(bench, APD_IRQ_SYMBOL_LOCK, "symbol lock rise");
  bench.state = kStateDataValid;
  check_cause(bench, APD_IRQ_DATA_VALID, "entering DATA_VALID");
  bench.state = APD_STATE_SYMBOL_SYNC;
  check_cause(bench, APD_IRQ_DATA_VALID, "leaving DATA_VALID");
  bench.events |= 1u << kEventSearchWrap;
  bench.step();
  bench.events &= ~(1u << kEventSearchWrap);
  check_cause(bench, APD_IRQ_SEARCH_WRAP, "search wrap");
  bench.timeout = true;
  bench.step();
  bench.timeout = false;
  check_cause(bench, APD_IRQ_TIMEOUT, "timeout");
  bench.notrans = true;
  check_cause(bench, APD_IRQ_NO_TRANSITION, "no-transition flag");
  bench.dropout = true;
  bench.step();
  bench.dropout = false;
  check_cause(bench, APD_IRQ_DROPOUT, "dropout");
  CHECK_EQ(bench.read(APD_DROPOUT_COUNT), (1u << 16) | 1u, "one dropout and one timeout counted");
  bench.tick = true;
  bench.run(4);
  bench.tick = false;
  check_cause(bench, APD_IRQ_TICK, "tick");

  // W1C of a pending cause in the same cycle as a new occurrence keeps the bit
  bench.dropout = true;
  bench.step();
  bench.dropout = false;
  bench.run(2);
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_DROPOUT) != 0, "dropout pending before the W1C");
  bench.start_write(APD_IRQ_STATUS, APD_IRQ_DROPOUT);
  bench.step();  // setup phase
  bench.dropout = true;
  bench.step();  // access phase, completes with zero wait states
  bench.dropout = false;
  CHECK(bench.transfer_done(), "W1C completed in the cycle of the new dropout");
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_DROPOUT) != 0, "cause raised with its W1C stays set");
  bench.write(APD_IRQ_STATUS, APD_IRQ_DROPOUT);

  // Disabled causes are recorded but keep irq low
  bench.write(APD_IRQ_ENABLE, APD_IRQ_ALL & ~APD_IRQ_DROPOUT);
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);
  bench.dropout = true;
  bench.step();
  bench.dropout = false;
  bench.run(2);
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_DROPOUT) != 0 && !bench.dut().irq,
        "disabled cause recorded without irq");
  bench.write(APD_IRQ_ENABLE, APD_IRQ_ALL);
  bench.step();
  CHECK(bench.dut().irq, "enabling a pending cause raises irq");
}

void test_snapshot(Bench& bench) {
  auto& rng = bench.rng();
  auto& dut = bench.dut();
  auto random_bits = [&](int width) {
    Bits bits(width);
    for (int lsb = 0; lsb < width; lsb += 32) bits.set(lsb, width - lsb < 32 ? width - lsb : 32, rng.next());
    return bits;
  };

  for (int round = 0; round < 3; ++round) {
    const Bits frontend = random_bits(kFrontendStatus.width());
    const Bits codegen = random_bits(kCodegenStatus.width());
    const Bits acq = random_bits(kAcqStatus.width());
    const Bits dll = random_bits(kDllStatus.width());
    const Bits carrier = random_bits(kCarrierStatus.width());
    const Bits symsync = random_bits(kSymsyncStatus.width());
    const Bits telemetry = random_bits(kTelemetry.width());
    dut.frontend_hostif_status = frontend.low64();
    dut.codegen_hostif_status = codegen.low64();
    copy_wide(dut.acq_hostif_status, acq);
    dut.dll_hostif_status = dll.low64();
    copy_wide(dut.carrier_hostif_status, carrier);
    copy_wide(dut.symsync_hostif_status, symsync);
    copy_wide(dut.supervisor_hostif_telemetry, telemetry);

    if (round == 1) {
      bench.tick = true;
      bench.run(5);
      bench.tick = false;
      bench.run(3);
    } else {
      bench.write(APD_CTRL, APD_CTRL_SNAPSHOT_MASK);
    }

    auto field = [](const Bits& bits, const Layout& layout, const char* name) {
      return static_cast<uint32_t>(bits.get(layout.lsb(name), layout.width(name)));
    };
    auto rate = codegen.get(kCodegenStatus.lsb("rate_offset"), 36);
    auto integrator = dll.get(kDllStatus.lsb("integrator"), 36);
    struct Expect {
      uint32_t address;
      uint32_t value;
    };
    const Expect expect[] = {
        {APD_FE_STATUS, APD_SET(APD_FE_STATUS_LEVEL, field(frontend, kFrontendStatus, "level")) |
                            APD_SET(APD_FE_STATUS_VGA_GAIN, field(frontend, kFrontendStatus, "vga_gain"))},
        {APD_FE_DIGITAL_GAIN, field(frontend, kFrontendStatus, "digital_gain")},
        {APD_CG_CHIP, field(codegen, kCodegenStatus, "code_chip")},
        {APD_CG_RATE_LO, static_cast<uint32_t>(rate)},
        {APD_CG_RATE_HI, static_cast<uint32_t>(rate >> 32)},
        {APD_ACQ_PEAK_INDEX, APD_SET(APD_ACQ_PEAK_INDEX_INDEX, field(acq, kAcqStatus, "peak_index")) |
                                 APD_SET(APD_ACQ_PEAK_INDEX_BIN, field(acq, kAcqStatus, "bin"))},
        {APD_ACQ_PEAK_ENERGY, field(acq, kAcqStatus, "peak_energy")},
        {APD_ACQ_NOISE_FLOOR, field(acq, kAcqStatus, "noise_floor")},
        {APD_ACQ_THRESHOLD, field(acq, kAcqStatus, "threshold")},
        {APD_ACQ_CROSS_COUNT, field(acq, kAcqStatus, "cross_count")},
        {APD_ACQ_RESTARTS, field(acq, kAcqStatus, "wrap_count")},
        {APD_ACQ_COUNTS, APD_SET(APD_ACQ_COUNTS_DWELLS, field(acq, kAcqStatus, "dwell_count")) |
                             APD_SET(APD_ACQ_COUNTS_DETECTIONS, field(acq, kAcqStatus, "detect_count"))},
        {APD_DLL_DISCRIMINATOR, field(dll, kDllStatus, "discriminator")},
        {APD_DLL_INTEGRATOR_LO, static_cast<uint32_t>(integrator)},
        {APD_DLL_INTEGRATOR_HI, static_cast<uint32_t>(integrator >> 32)},
        {APD_CR_DOPPLER, field(carrier, kCarrierStatus, "doppler")},
        {APD_CR_LOCK, APD_SET(APD_CR_LOCK_METRIC, field(carrier, kCarrierStatus, "lock_metric")) |
                          APD_SET(APD_CR_LOCK_FALSELOCK_COUNT,
                                  field(carrier, kCarrierStatus, "falselock_count"))},
        {APD_CR_ARM_GAIN, field(carrier, kCarrierStatus, "arm_gain")},
        {APD_SS_GAIN, APD_SET(APD_SS_GAIN_GAIN, field(symsync, kSymsyncStatus, "gain")) |
                          APD_SET(APD_SS_GAIN_LOCK_METRIC, field(symsync, kSymsyncStatus, "lock_metric"))},
        {APD_SS_TIMING, field(symsync, kSymsyncStatus, "timing_error")},
        {APD_SS_TRANSITIONS,
         APD_SET(APD_SS_TRANSITIONS_EVEN, field(symsync, kSymsyncStatus, "count_even")) |
             APD_SET(APD_SS_TRANSITIONS_ODD, field(symsync, kSymsyncStatus, "count_odd")) |
             APD_SET(APD_SS_TRANSITIONS_MID_PARITY, field(symsync, kSymsyncStatus, "mid_parity"))},
        {APD_TLM_RATIO, APD_SET(APD_TLM_RATIO_CN0, field(telemetry, kTelemetry, "cn0")) |
                            APD_SET(APD_TLM_RATIO_ESN0, field(telemetry, kTelemetry, "esn0"))},
        {APD_TLM_DOPPLER, field(telemetry, kTelemetry, "doppler")},
        {APD_TLM_CODE_PHASE,
         APD_SET(APD_TLM_CODE_PHASE_PHASE, field(telemetry, kTelemetry, "code_phase")) |
             APD_SET(APD_TLM_CODE_PHASE_VALID, field(telemetry, kTelemetry, "valid"))},
    };

    // Inputs move on, the snapshot must not
    dut.frontend_hostif_status = ~dut.frontend_hostif_status & ((1ull << kFrontendStatus.width()) - 1);
    for (const auto& item : expect) {
      const uint32_t value = bench.read(item.address);
      CHECK(value == item.value, "snapshot 0x%03x round %d: 0x%08x, expected 0x%08x", item.address, round,
            value, item.value);
    }
    if (round == 1) CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_TICK) != 0, "tick sets its cause");
  }
}

void test_reset_traffic(Bench& bench) {
  auto& sink = bench.sink();
  bench.state = kStateDataValid;
  bench.write(APD_FE_SETTLE, 0x4321);
  bench.write(APD_CTRL, APD_CTRL_ENABLE_MASK);
  sink.stall(true);
  for (int index = 0; index < 6; ++index) {
    bench.symbol_valid = true;
    bench.symbol_value = index + 7;
    bench.step();
  }
  bench.symbol_valid = false;
  bench.step();
  CHECK(bench.dut().axis_tvalid, "beat on offer before the hardware reset");

  // Reset in the access phase of a write
  bench.start_write(APD_FE_SETTLE, 0x5555);
  bench.step();
  bench.hardware_reset(true);
  CHECK(!bench.dut().axis_tvalid && !bench.dut().apb_pready && !bench.dut().irq,
        "outputs drop as reset asserts");
  bench.run(3);

  // The setup phase in the last reset cycle, the access phase in the first cycle after it
  bench.start_read(APD_FE_SETTLE);
  bench.step();
  bench.hardware_reset(false);
  bench.finish_transfer();
  const auto& transfer = bench.last_transfer();
  CHECK(transfer.wait_states == 1 && !transfer.error, "first access after reset: %u wait states",
        transfer.wait_states);
  CHECK_EQ(transfer.data, APD_FE_SETTLE_RESET, "shadow back at its reset value");
  CHECK_EQ(bench.read(APD_CTRL), 0u, "CTRL back at reset");
  sink.forget();
  sink.clear();
  sink.stall(false);
  bench.run(10);
  CHECK(sink.beats().empty(), "no beat survives the hardware reset");
  CHECK_EQ(bench.read(APD_FIFO_STATUS), 0u, "FIFO empty after reset");
}

// Requests that meet in one cycle, each with the outcome of the interface table
void test_meetings(Bench& bench) {
  auto& dut = bench.dut();
  bench.write(APD_IRQ_ENABLE, 0);
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);

  // IRQ_ENABLE write in the cycle of a new cause
  bench.start_write(APD_IRQ_ENABLE, APD_IRQ_DROPOUT);
  bench.step();
  bench.dropout = true;
  bench.step();
  bench.dropout = false;
  CHECK(bench.transfer_done(), "IRQ_ENABLE write completed in the cycle of the dropout");
  CHECK(dut.irq, "irq high in the cycle after the enable write and the cause");
  CHECK_EQ(bench.read(APD_IRQ_ENABLE), APD_IRQ_DROPOUT, "enable write took effect");
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_DROPOUT) != 0, "cause recorded with the enable write");
  bench.write(APD_IRQ_ENABLE, 0);
  bench.write(APD_IRQ_STATUS, APD_IRQ_ALL);

  // Counter clear in the cycle of a counted symbol
  bench.write(APD_CTRL, APD_CTRL_ENABLE_MASK);
  bench.state = kStateDataValid;
  bench.run(2);
  for (int index = 0; index < 3; ++index) {
    bench.symbol_valid = true;
    bench.symbol_value = index + 1;
    bench.step();
  }
  bench.symbol_valid = false;
  bench.run(4);
  CHECK_EQ(bench.read(APD_SYMBOL_COUNT), 3u, "three symbols counted before the clear");
  bench.start_write(APD_CTRL, APD_CTRL_ENABLE_MASK | APD_CTRL_COUNT_CLEAR_MASK);
  bench.step();
  bench.symbol_valid = true;
  bench.symbol_value = 9;
  bench.step();
  bench.symbol_valid = false;
  CHECK(bench.transfer_done(), "clear completed in the cycle of the symbol");
  bench.run(4);
  CHECK_EQ(bench.read(APD_SYMBOL_COUNT), 0u, "the clear wins over the symbol in its cycle");
  CHECK(bench.sink().beats().size() == 4 && bench.sink().beats().back() == 9,
        "the symbol of the clear cycle still enters the stream");

  // CTRL.SNAPSHOT write in the cycle of a tick edge, which reaches the logic three cycles later
  dut.frontend_hostif_status = (uint64_t{0xA5} << 32) | (uint64_t{0x1234} << 16) | 0x0567;
  bench.tick = true;
  bench.step();
  bench.start_write(APD_CTRL, APD_CTRL_ENABLE_MASK | APD_CTRL_SNAPSHOT_MASK);
  bench.step();
  bench.step();
  CHECK(bench.transfer_done(), "snapshot write completed in the cycle of the tick edge");
  dut.frontend_hostif_status = 0;
  bench.run(4);
  bench.tick = false;
  CHECK_EQ(bench.read(APD_FE_STATUS), 0x00A51234u, "one snapshot of the status at the write");
  CHECK((bench.read(APD_IRQ_STATUS) & APD_IRQ_TICK) != 0, "tick cause set by the same edge");

  // CTRL write with ENABLE 0 and SOFT_RESET 1
  bench.state = APD_STATE_CARRIER_TRACK;
  bench.run(2);
  bench.soft_reset_high_cycles = 0;
  bench.write(APD_CTRL, APD_CTRL_SOFT_RESET_MASK);
  CHECK(dut.hostif_top_soft_reset, "soft reset raised by the write that clears ENABLE");
  CHECK_EQ(dut.hostif_supervisor_ctrl, 0u, "enable low from the same write");
  bench.state = kStateIdle;
  bench.run(40);
  CHECK(dut.chain_rst_n && !dut.hostif_top_soft_reset, "chain back out of reset");
  CHECK_EQ(bench.soft_reset_high_cycles, uint64_t{16}, "soft reset pulse length");
  CHECK_EQ(bench.read(APD_CTRL), 0u, "ENABLE stays clear after the soft reset");
  CHECK_EQ(dut.hostif_supervisor_ctrl, 0u, "the chain stays in IDLE");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  apd::Plusargs args(argc, argv);
  const std::string test = args.text("test", "reset_values");
  const uint64_t seed = static_cast<uint64_t>(args.integer("seed", 1));

  Bench bench(seed);
  bench.reset();
  std::printf("hostif_smoke: test %s, seed %llu\n", test.c_str(), (unsigned long long)seed);

  if (test == "reset_values") test_reset_values(bench);
  else if (test == "register_access") test_register_access(bench);
  else if (test == "apply") test_apply(bench);
  else if (test == "apply_runtime") test_apply_runtime(bench);
  else if (test == "apply_limits") test_apply_limits(bench);
  else if (test == "config_ports") test_config_ports(bench);
  else if (test == "stream") test_stream(bench);
  else if (test == "soft_reset") test_soft_reset(bench);
  else if (test == "stream_soft_reset") test_stream_soft_reset(bench);
  else if (test == "interrupt") test_interrupt(bench);
  else if (test == "snapshot") test_snapshot(bench);
  else if (test == "reset_traffic") test_reset_traffic(bench);
  else if (test == "meetings") test_meetings(bench);
  else apd::Report::get().fail("unknown test %s", test.c_str());

  std::printf("cycles: %llu\n", (unsigned long long)bench.cycle());
  bench.dut().final();
  return apd::Report::get().finish();
}
