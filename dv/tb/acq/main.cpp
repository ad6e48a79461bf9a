#include <cmath>
#include <cstdio>
#include <algorithm>
#include <cstring>
#include <deque>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vapd_tb_acq.h"
#include "acq_model.h"
#include "bench.h"
#include "codegen_model.h"
#include "fixed_point.h"
#include "random_source.h"
#include "svdpi.h"

using namespace apd;

namespace {

constexpr int kIdle = 0;
constexpr int kAgcSettle = 1;
constexpr int kPnSearch = 2;
constexpr int kPnVerify = 3;
constexpr int kCodePullin = 4;
constexpr double kBasebandRate = 1e9 / 48.0;

struct RamAccess {
  uint64_t cycle;
  int instance;
  bool read;
  int read_row;
  bool write;
  int write_row;
  uint64_t data;
};

uint64_t current_cycle = 0;
std::vector<RamAccess> accesses;
uint64_t foreign_accesses = 0;

}  // namespace

// Called by the monitor bound to every apd_rf_1r1w, at each clock edge with an access
extern "C" void apd_acq_rf_access(const char *path, int rd_en, int rd_addr, int wr_en, int wr_addr,
                                  unsigned long long wr_data) {
  const char *lane = std::strstr(path, "u_energy.g_lane[");
  if (!lane || !std::strstr(path, "u_cells")) {
    ++foreign_accesses;
    return;
  }
  RamAccess access;
  access.cycle = current_cycle;
  access.instance = std::atoi(lane + std::strlen("u_energy.g_lane["));
  access.read = rd_en != 0;
  access.read_row = rd_addr;
  access.write = wr_en != 0;
  access.write_row = wr_addr;
  access.data = wr_data;
  accesses.push_back(access);
}

namespace {

struct Expectation {
  bool training;
  bool verify;
  int centre;
};

struct Counters {
  uint64_t writes = 0, cells = 0, reads_checked = 0, dwells = 0, detections = 0, verify_passes = 0, verify_fails = 0;
  uint64_t slews = 0, used_segments = 0;
};

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  CaseFile cases = load_case(context);
  if (cases.unsigned_integer("fast_reacq", 0)) {
    const char *enable[] = {"+fast_reacq_port"};
    context.commandArgsAdd(1, enable);
  }

  // CASE SETTINGS
  AcqConfig config;
  config.seg_len = static_cast<uint32_t>(cases.unsigned_integer("seg_len", 48));
  config.dwell_len = static_cast<uint32_t>(cases.unsigned_integer("dwell_len", 8));
  config.energy_shift = static_cast<uint32_t>(cases.unsigned_integer("energy_shift", 0));
  config.input_shift = static_cast<uint32_t>(cases.unsigned_integer("input_shift", 4));
  config.thresh_mult = static_cast<uint32_t>(cases.unsigned_integer("thresh_mult", 99072));
  config.floor_shift = static_cast<uint32_t>(cases.unsigned_integer("floor_shift", 3));
  config.verify_a = static_cast<uint32_t>(cases.unsigned_integer("verify_a", 2));
  config.verify_b = static_cast<uint32_t>(cases.unsigned_integer("verify_b", 3));
  config.holdin_misses = static_cast<uint32_t>(cases.unsigned_integer("holdin_misses", 4));
  config.bin_step = cases.integer("bin_step", 0);
  config.bin_count = static_cast<uint32_t>(cases.unsigned_integer("bin_count", 1));
  config.code_blocks = static_cast<uint32_t>(cases.unsigned_integer("code_blocks", 1));
  config.holdin_shift = static_cast<uint32_t>(cases.unsigned_integer("holdin_shift", 4));
  config.holdin_mult = static_cast<uint32_t>(cases.unsigned_integer("holdin_mult", 320));

  CodegenConfig code;
  code.chip_rate = static_cast<uint64_t>(
      std::llround(2.0 * cases.real("chips_per_second", 3.08e6) / kBasebandRate * 281474976710656.0));
  code.lfsr1_taps = static_cast<uint32_t>(cases.unsigned_integer("lfsr1_taps", 0x204));
  code.lfsr1_init = static_cast<uint32_t>(cases.unsigned_integer("lfsr1_init", 0x3ff));
  code.lfsr1_len = static_cast<uint32_t>(cases.unsigned_integer("lfsr1_stages", 10) - 1);
  code.lfsr2_taps = 0x3a6;
  code.lfsr2_init = static_cast<uint32_t>(cases.unsigned_integer("lfsr2_init", 0x3ff));
  code.lfsr2_len = 9;
  code.gold = cases.integer("gold", 1) != 0;
  code.period = static_cast<uint32_t>(cases.unsigned_integer("period", 1023));

  const uint64_t seed = cases.unsigned_integer("seed", 1);
  const uint64_t cycles = cases.unsigned_integer("cycles", 400000);
  const uint64_t idle_cycles = cases.unsigned_integer("idle_cycles", 200);
  const uint64_t settle_cycles = cases.unsigned_integer("settle_cycles", 0);  // AGC_SETTLE fills the code line
  int64_t code_delay = cases.integer("code_delay", 0);  // half-chips
  int64_t signal_rate_offset = cases.integer("signal_rate_offset", 0);  // code rate of the signal, 2^-48
  double amplitude = cases.real("amplitude", 0.0);        // baseband LSB per rail
  double noise_sigma = cases.real("noise_sigma", 40.0);
  const double frequency = cases.real("frequency", 0.0);        // residual carrier, Hz
  const bool expect_lock = cases.integer("expect_verified", 0) != 0;
  uint64_t search_entries = cases.unsigned_integer("search_entries", 1);
  const uint64_t restart_after = cases.unsigned_integer("restart_after_dwells", 0);  // IDLE pulse after this many
  const uint64_t reset_after = cases.unsigned_integer("reset_after_dwells", 0);      // reset in the next dwell
  const uint64_t reset_delay = cases.unsigned_integer("reset_delay", 3000);          // cycles after the decision
  const uint64_t reset_cycles = cases.unsigned_integer("reset_cycles", 5);
  // IDLE at an edge of the first segment of the dwell after this many decisions: "first" in the cycle
  // its first sample is stored, "replay" in the cycle its replay starts
  const uint64_t abort_after = cases.unsigned_integer("abort_after_dwells", 0);
  const std::string abort_edge = cases.text("abort_edge", "first");
  // PN_VERIFY one cycle after the first block slew is accepted, before any detection
  const bool verify_in_slew = cases.integer("verify_in_block_slew", 0) != 0;
  const double holdin_amplitude = cases.real("holdin_amplitude", 0.0);  // despread prompt, LSB per rail
  const double holdin_noise = cases.real("holdin_noise", 0.0);
  const uint64_t fade_after = cases.unsigned_integer("fade_after_dwells", 0);  // hold-in dwells before the fade
  const int64_t expect_training = cases.integer("expect_training_dwells", -1);
  // Fast reacquisition after the first PN loss: the code jumps and verify starts at hypothesis 0
  uint64_t fast_entries = cases.unsigned_integer("fast_reacq", 0);
  const int64_t fast_jump = cases.integer("fast_jump", 0);                    // half-chips at the loss
  const uint32_t fast_window = static_cast<uint32_t>(cases.unsigned_integer("fast_window", 4));
  const int64_t expect_fast_rejects = cases.integer("expect_fast_rejects_min", -1);
  // Code-rate handover: coasting rate of a fast pass, and a verify dwell (1 = first) with the signal removed
  const int64_t coast_rate = cases.integer("coast_rate", 0);
  const uint64_t faded_verify_dwell = cases.unsigned_integer("faded_verify_dwell", 0);
  // Closed rate against the stimulus: "residual" needs the residual within this many half-chips over the
  // span of its positions, "rate_in_use" needs the rate in use unchanged
  const std::string expect_handover = cases.text("expect_handover", "");
  const double handover_tolerance = cases.real("handover_tolerance", 1.5);

  // RANDOM CONFIGURATION
  // Settings and stimulus drawn from the case seed. The model decides every outcome, so no event is
  // expected in advance.
  if (cases.integer("random_config", 0)) {
    RandomSource draw(cases.unsigned_integer("seed", 1) * 7919 + 17);
    const int64_t lengths[] = {20, 32, 33, 40, 47, 48, 49, 56, 63, 64, 100};
    config.seg_len = static_cast<uint32_t>(lengths[draw.below(11)]);
    config.dwell_len = static_cast<uint32_t>(draw.range(0, 6));
    config.input_shift = static_cast<uint32_t>(draw.range(2, 5));
    config.energy_shift = static_cast<uint32_t>(draw.range(0, 4));
    config.floor_shift = static_cast<uint32_t>(draw.range(0, 4));
    config.thresh_mult = static_cast<uint32_t>(draw.range(160000, 400000));
    config.verify_a = static_cast<uint32_t>(draw.range(1, 3));
    config.verify_b = static_cast<uint32_t>(draw.range(config.verify_a, 4));
    config.bin_count = static_cast<uint32_t>(draw.range(0, 4));
    config.bin_step = draw.range(-1000000000, 1000000000);
    config.code_blocks = static_cast<uint32_t>(draw.range(1, 2));
    code.chip_rate = static_cast<uint64_t>(
        std::llround(2.0 * (2.5e6 + 2.5e6 * draw.uniform()) / kBasebandRate * 281474976710656.0));
    const uint64_t family = draw.below(3);
    if (family == 1) {
      code.lfsr1_len = 10;
      code.lfsr1_taps = 0x402;
      code.lfsr1_init = static_cast<uint32_t>(draw.range(1, 0x7ff));
      code.gold = false;
      code.period = static_cast<uint32_t>(draw.range(1500, 2047));
    } else if (family == 2) {
      code.lfsr1_len = 12;
      code.lfsr1_taps = 0x100d;
      code.lfsr1_init = static_cast<uint32_t>(draw.range(1, 0x1fff));
      code.gold = false;
      code.period = static_cast<uint32_t>(draw.range(2100, 4000));
    }
    code_delay = draw.range(0, 4095);
    signal_rate_offset = draw.range(-100000000000, 100000000000);
    amplitude = draw.below(4) ? 20.0 + 20.0 * draw.uniform() : 0.0;
    noise_sigma = 30.0 + 20.0 * draw.uniform();
    search_entries = 3;
    std::printf("random configuration: M %u N %u input shift %u energy shift %u floor shift %u mult %u verify %u of "
                "%u bins %u step %lld blocks %u chip rate word %llu period %u gold %d delay %lld rate offset %lld "
                "amplitude %.1f noise %.1f\n",
                config.seg_len, config.dwell_len, config.input_shift, config.energy_shift, config.floor_shift,
                config.thresh_mult, config.verify_a, config.verify_b, config.bin_count, (long long)config.bin_step,
                config.code_blocks, (unsigned long long)code.chip_rate, code.period, code.gold, (long long)code_delay,
                (long long)signal_rate_offset, amplitude, noise_sigma);
  }

  // Setting changes, "change<n> WHEN FIELD VALUE [DELAY]". WHEN is a count of dwell decisions or
  // pn_loss, and a change with a DELAY in cycles after that moment must land in mid-dwell.
  struct Change {
    uint64_t dwells = 0;
    bool at_pn_loss = false;
    std::string field;
    int64_t value = 0;
    uint64_t delay = 0;
  };
  std::vector<Change> changes;
  for (int n = 1; cases.has("change" + std::to_string(n)); ++n) {
    std::istringstream fields(cases.text("change" + std::to_string(n)));
    Change change;
    std::string when, value, delay;
    fields >> when >> change.field >> value >> delay;
    change.at_pn_loss = when == "pn_loss";
    if (!change.at_pn_loss) change.dwells = static_cast<uint64_t>(CaseFile::parse_integer(when));
    change.value = CaseFile::parse_integer(value);
    if (!delay.empty()) change.delay = static_cast<uint64_t>(CaseFile::parse_integer(delay));
    changes.push_back(change);
  }
  // A fast verify returns to PN_SEARCH this many cycles after its entry, abandoning the dwell in progress
  const uint64_t fast_verify_timeout = cases.unsigned_integer("fast_verify_timeout", 0);
  const int64_t expect_abandoned_training = cases.integer("expect_abandoned_training_dwells", -1);
  // Training dwells right after an abandoned dwell whose peak lies above the threshold
  const int64_t expect_suppressed = cases.integer("expect_suppressed_detections", -1);
  RandomSource random(seed);

  std::printf("case %s seed %llu cycles %llu M %u N %u shift %u/%u mult %u code delay %lld amplitude %.1f "
              "noise %.1f\n",
              cases.path().c_str(), (unsigned long long)seed, (unsigned long long)cycles, config.seg_len,
              config.dwell_len, config.input_shift, config.energy_shift, config.thresh_mult, (long long)code_delay,
              amplitude, noise_sigma);

  Bench<Vapd_tb_acq> bench(context, cycles + reset_cycles + 100);
  CodegenModel replica(code);
  AcqModel model(config);
  Scoreboard board(std::atoi(plusarg(context, "report", "10").c_str()));
  Counters count;
  const bool trace_writes = plusarg(context, "trace", "0") != "0";

  bench->cfg_seg_len = config.seg_len;
  bench->cfg_dwell_len = config.dwell_len;
  bench->cfg_energy_shift = config.energy_shift;
  bench->cfg_input_shift = config.input_shift;
  bench->cfg_thresh_mult = config.thresh_mult;
  bench->cfg_floor_shift = config.floor_shift;
  bench->cfg_verify_a = config.verify_a;
  bench->cfg_verify_b = config.verify_b;
  bench->cfg_holdin_misses = config.holdin_misses;
  bench->cfg_bin_step = static_cast<uint64_t>(config.bin_step) & unsigned_max(36);
  bench->cfg_bin_count = config.bin_count;
  bench->cfg_code_blocks = config.code_blocks;
  bench->cfg_holdin_shift = config.holdin_shift;
  bench->cfg_holdin_mult = config.holdin_mult;
  bench->ctrl_state = kIdle;
  bench.reset();

  // Signal position, independent of the replica's slews
  uint64_t signal_acc = 0;
  bool signal_carry = false;
  int64_t signal_position = 2;
  double carrier_phase = random.uniform() * 2.0 * M_PI;
  const uint32_t slot_phase = static_cast<uint32_t>(random.below(16));

  // Supervisor script
  int state = kIdle;
  bool entry = false;
  uint64_t entry_cycle = 0, searches_left = search_entries;
  uint64_t state_change_at = idle_cycles;
  int next_state = settle_cycles ? kAgcSettle : kPnSearch;

  // Model control state
  bool training_pending = true;
  int verify_centre = 0;
  uint32_t verify_dwells = 0, verify_crossings = 0;
  uint32_t search_bin = 0, search_block = 0;
  bool search_resume = false;     // the next search entry follows a failed verify
  int64_t recentre_offset = 0;    // net delay of the verify recentres since the search position
  uint64_t training_dwells = 0, recentres = 0, decided_dwells = 0;
  uint64_t status_wraps = 0;  // search restarts since the last reset
  bool fast_mode = false, fast_pending = false;
  int64_t fast_drift = 0;
  uint64_t fast_rejects = 0;
  std::vector<uint32_t> expected_bins;
  int last_used_segment = -1;
  std::map<int, bool> segment_first;  // segments seen in writes, and whether they loaded
  bool reset_pending = false;
  uint64_t reset_cycle = 0, resets_done = 0;
  std::vector<DwellResult> results_to_check;
  uint32_t last_dwell_count = 0;
  uint64_t last_decision = 0, last_slew_end = 0;
  uint64_t steps_since_restart = 0, line_ready = UINT64_MAX;  // 4096 steps after a restart
  bool busy_before = false;
  int expected_slew = -1;
  bool expected_advance = false;
  std::vector<int> verified_slews;
  bool aligned_seen = false;
  int64_t aligned_residual = 0;  // code delay left after the verify slew
  bool final_slew_expected = false;
  int64_t final_slew_error = 0;         // requested delay less the stimulus delay at the acceptance
  uint64_t final_slew_samples = 0;      // samples from the acceptance to the verified pulse
  bool final_slew_running = false;
  std::deque<int64_t> sample_positions;  // signal position of each sample on its way through the replica
  int64_t word_position = 0;             // signal position of the newest replica word
  uint64_t detect_pulses = 0, verified_pulses = 0, fail_pulses = 0, wrap_pulses = 0, expected_wraps = 0;
  int pending_status_check = -1;
  DwellResult status_expect;
  std::set<std::pair<int, uint64_t>> reads_seen;  // (instance * 256 + row, cycle)
  uint64_t unexpected_reads = 0;
  uint64_t prior_dwell_key = 0;
  uint64_t stored_samples = 0;  // since reset, so stored sample n opens a segment when n mod M is 0
  bool abort_armed = false, abort_segment_open = false;
  uint64_t abort_at = UINT64_MAX, aborts_done = 0;
  bool verify_forced = false;
  uint64_t requests_while_busy = 0;

  // Handover model: verify positions in one frame that follows the verify slews
  bool frame_open = false;
  int64_t frame_first = 0, frame_net = 0, frame_last = 0;
  uint64_t frame_first_cycle = 0, frame_last_cycle = 0;
  // Final slew to the latest position carried forward by the residual drift
  bool slew_predicted = false;
  int64_t predicted_base = 0, predicted_residual = 0;
  uint64_t predicted_middle_cycle = 0;
  uint64_t predicted_checks = 0;
  double predicted_worst = 0.0;
  bool residual_valid = false;
  int64_t residual = 0;
  uint64_t residual_samples = 0;
  bool bin_held = false;  // the bin reads zero from the handover to the next search entry
  uint64_t handover_pulses = 0, handover_closed_checks = 0, verify_decisions = 0;
  int64_t last_closed_rate = 0;
  std::deque<uint64_t> expected_misses;
  uint64_t miss_dwells = 0, miss_pulses = 0;
  const int64_t rate_limit = (int64_t(1) << 35) - 1;
  auto frame_clear = [&]() {
    slew_predicted = false;
    frame_open = false;
    frame_net = 0;
    residual_valid = false;
  };
  auto frame_position = [&](int64_t position, uint64_t start_cycle) {
    if (!frame_open) {
      frame_open = true;
      frame_first = position;
      frame_first_cycle = start_cycle;
      return;
    }
    frame_last = position;
    frame_last_cycle = start_cycle;
    int64_t change = position - frame_first;
    const int64_t span = model.code_span();
    if (span > 0 && span <= kHypotheses) {
      if (change >= span / 2) change -= span;
      else if (change < -(span / 2)) change += span;
    }
    const uint64_t samples = (start_cycle - frame_first_cycle) / 16;
    const uint64_t minimum = uint64_t(std::min<uint32_t>(std::max<uint32_t>(config.seg_len, 32), 64)) *
                             (config.dwell_len ? config.dwell_len : 1);
    residual_valid = samples >= minimum;
    if (!residual_valid) return;
    const uint64_t magnitude = std::min<uint64_t>(std::llabs(change), 65535);
    const unsigned __int128 quotient = (static_cast<unsigned __int128>(magnitude) << 48) / samples;
    const int64_t limited = quotient > static_cast<unsigned __int128>(rate_limit) ? rate_limit
                                                                                   : static_cast<int64_t>(quotient);
    residual = change > 0 ? -limited : limited;
    residual_samples = samples;
  };

  // Hold-in model
  const uint32_t length = config.seg_len < 32 ? 32 : (config.seg_len > 64 ? 64 : config.seg_len);
  uint32_t piece_length = length <= 48 ? length : length >> 1;
  uint32_t dwell_pieces = (config.dwell_len ? config.dwell_len : 1) * (length <= 48 ? 1 : 2);
  uint64_t holdin_floor = 0;
  int32_t piece_i = 0, piece_q = 0;
  uint32_t piece_fill = 0, pieces_done = 0, misses = 0;
  uint64_t holdin_energy = 0, holdin_dwells = 0, holdin_checks = 0, prompts = 0;
  bool expected_lock = false;
  int64_t lock_check_at = -1;
  uint64_t prompt_at = UINT64_MAX;
  auto offset_of_bin = [&](uint32_t bin) -> int64_t {
    if (bin == 0) return 0;
    const int64_t magnitude = (bin + 1) / 2;
    return (bin % 2 ? 1 : -1) * magnitude * config.bin_step;
  };
  // Setting changes, applied at once or after their delay
  std::vector<std::pair<uint64_t, Change>> scheduled_changes;
  uint64_t mid_dwell_changes = 0, applied_changes = 0;
  auto apply_change = [&](const Change &change, uint64_t cycle) {
    const uint32_t value = static_cast<uint32_t>(change.value);
    if (change.field == "seg_len") {
      config.seg_len = value;
      bench->cfg_seg_len = value;
    } else if (change.field == "dwell_len") {
      config.dwell_len = value;
      bench->cfg_dwell_len = value;
    } else if (change.field == "energy_shift") {
      config.energy_shift = value;
      bench->cfg_energy_shift = value;
    } else if (change.field == "input_shift") {
      config.input_shift = value;
      bench->cfg_input_shift = value;
    } else if (change.field == "thresh_mult") {
      config.thresh_mult = value;
      bench->cfg_thresh_mult = value;
    } else if (change.field == "floor_shift") {
      config.floor_shift = value;
      bench->cfg_floor_shift = value;
    } else if (change.field == "bin_step") {
      config.bin_step = change.value;
      bench->cfg_bin_step = static_cast<uint64_t>(change.value) & unsigned_max(36);
    } else {
      finish_fail("unknown setting %s in a change line", change.field.c_str());
    }
    model.set_config(config);
    ++applied_changes;
    std::printf("cycle %llu after dwell %llu: %s = %lld\n", (unsigned long long)cycle,
                (unsigned long long)decided_dwells, change.field.c_str(), (long long)change.value);
  };
  auto schedule_change = [&](const Change &change, uint64_t cycle) {
    if (change.delay == 0) apply_change(change, cycle);
    else scheduled_changes.push_back({cycle + change.delay, change});
  };
  auto config_key = [&]() {
    const uint64_t seg_len = std::min<uint32_t>(std::max<uint32_t>(config.seg_len, 32), 64);
    const uint64_t dwell_len = config.dwell_len ? config.dwell_len : 1;
    return (seg_len << 40) | (dwell_len << 16) | (uint64_t(config.energy_shift) << 8) |
           config.input_shift;
  };


  // Search and verify decisions of the model, taken when a dwell completes
  auto advance_position = [&]() {
    if (++search_block < (config.code_blocks ? config.code_blocks : 1)) return false;
    search_block = 0;
    if (++search_bin < (config.bin_count ? config.bin_count : 1)) return false;
    search_bin = 0;
    return true;
  };
  // Counted when the engine's own decision is seen, since the model finishes a dwell earlier
  struct Decision {
    int transition = kIdle;
    bool wrap = false;
    bool detect = false, pass = false, fail = false;
  };
  // A long code moves a verify centre within 8 half-chips of a line edge to 64 inside it
  auto recentre_check = [&]() {
    const uint32_t span = model.code_span();
    const bool short_code = span > 0 && span <= static_cast<uint32_t>(kHypotheses);
    if (short_code || (verify_centre >= 8 && verify_centre <= kHypotheses - 1 - 8)) return;
    expected_advance = verify_centre < 8;
    const int target = expected_advance ? 64 : kHypotheses - 1 - 64;
    expected_slew = std::abs(verify_centre - target);
    recentre_offset += expected_advance ? -expected_slew : expected_slew;
    verify_centre = target;
    ++recentres;
  };
  auto decide = [&](const DwellResult &r) -> Decision {
    Decision decision;
    int &transition = decision.transition;
    if (!r.verify) {
      // Every search decision starts a new frame, and only verify positions enter it
      if (!r.training) frame_clear();
      if (r.crossed) {
        decision.detect = true;
        verify_centre = r.peak_index;
        transition = kPnVerify;
      } else if (!r.training) {
        if (config.code_blocks > 1) {
          expected_slew = 4096;
          expected_advance = false;
        }
        decision.wrap = advance_position();
      }
    } else if (!r.training) {
      ++verify_dwells;
      int step = 0;
      for (int offset = 0; offset < 5; ++offset)
        if (model.window_hypothesis(r.centre - 2 + offset) == r.peak_index) step = offset - 2;
      const bool inside = !fast_mode || std::llabs(fast_drift + step) <= static_cast<int64_t>(fast_window);
      if (r.crossed && !inside) ++fast_rejects;
      if (r.crossed && inside) {
        ++verify_crossings;
        verify_centre = r.peak_index;
        fast_drift += step;
        // A maximum on the first or last window hypothesis gives no position
        if (step != -2 && step != 2)
          frame_position(r.peak_index + frame_net, model.segment_start_cycle(r.first_segment));
      }
      const uint32_t needed = config.verify_a;
      if (verify_crossings >= needed) {
        decision.pass = true;
        expected_slew = verify_centre ? verify_centre : -1;
        expected_advance = false;
        final_slew_expected = verify_centre != 0;
        if (residual_valid) {
          const uint64_t half_dwell = uint64_t(std::min<uint32_t>(std::max<uint32_t>(config.seg_len, 32), 64)) *
                                      (config.dwell_len ? config.dwell_len : 1) / 2;
          slew_predicted = true;
          predicted_base = frame_last - frame_net;
          predicted_residual = residual;
          predicted_middle_cycle = frame_last_cycle + half_dwell * 16;
          final_slew_expected = true;
        }
      } else if (verify_crossings + (config.verify_b - verify_dwells) < needed) {
        decision.fail = true;
        if (searches_left > 1) {
          --searches_left;
          transition = kPnSearch;
          // Search resumes after the position that detected, or from the start after a fast verify
          if (!fast_mode) {
            decision.wrap = advance_position();
            search_resume = true;
          }
        }
      } else {
        recentre_check();
      }
    }
    return decision;
  };
  std::vector<Decision> transitions;
  int transition_of_check = kIdle;

  // Half-chips by which the replica leads the received code, wrapped to one code period
  auto replica_lead = [&]() -> int64_t {
    const int64_t span = 2 * static_cast<int64_t>(code.period);
    // The code generator already shows the next word, whose sample still waits in the queue
    const Replica &newest = replica.replica();
    const int64_t position = newest.valid && !sample_positions.empty() ? sample_positions.front() : word_position;
    const int64_t behind = static_cast<int64_t>(newest.phase) - (position - code_delay);
    return ((behind % span) + span + span / 2) % span - span / 2;
  };

  // Distance of a slew count from the predicted position at this cycle, modulo the code where it
  // wraps, and the allowance for the samples between the target's computation and this cycle
  auto prediction_error = [&](int64_t count, uint64_t at_cycle, double &allowed) -> double {
    const double samples = (static_cast<double>(at_cycle) - static_cast<double>(predicted_middle_cycle)) / 16.0;
    const double rate = static_cast<double>(predicted_residual) / 281474976710656.0;
    double target = static_cast<double>(predicted_base) - rate * samples;
    const int64_t span = model.code_span();
    double error = static_cast<double>(count) - target;
    if (span > 0 && span <= kHypotheses) {
      error = std::fmod(error, static_cast<double>(span));
      if (error > span / 2.0) error -= span;
      if (error < -span / 2.0) error += span;
    } else {
      target = std::min(std::max(target, 0.0), static_cast<double>(kHypotheses - 1));
      error = static_cast<double>(count) - target;
    }
    allowed = 0.5 + std::fabs(rate) * 8.0 + 1e-6;
    return error;
  };

  // A state change in mid-dwell abandons the dwell. The test places it where the segment in replay has
  // already written its first pass, so every later write of that segment is one the model expects.
  uint64_t timeout_at = UINT64_MAX, abandoned_training = 0, suppressed_detections = 0;
  bool after_abandon = false;
  auto leave_state = [&](uint64_t cycle) {
    if (!model.dwell_open()) return;
    board.check(last_used_segment == model.segments() - 1,
                "cycle %llu dwell abandoned before segment %d reached its first write", (unsigned long long)cycle,
                model.segments() - 1);
    std::printf("cycle %llu %s dwell abandoned after %u of %u segments%s\n", (unsigned long long)cycle,
                state == kPnVerify ? "verify" : "search", model.dwell_segments(), config.dwell_len,
                model.dwell_training() ? ", a training dwell" : "");
    if (model.dwell_training()) ++abandoned_training;
    model.abandon_dwell();
    after_abandon = true;
  };
  int64_t bin_before_cycle = 0;
  int64_t dwell_offset = 0;  // bin offset formed at the last bin change, with the step of that cycle
  bool pn_loss_seen = false;

  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    current_cycle = cycle;

    // RESET IN MID-DWELL
    // The engine alone is reset and the replica stream goes on, so a replica word can arrive in the first
    // cycle after the reset. The supervisor then passes through IDLE into a fresh search.
    if (reset_pending && cycle >= reset_cycle && replica.replica().valid) {
      reset_pending = false;
      bench->rst_n = 0;
      for (uint64_t n = 0; n < reset_cycles; ++n) {
        accesses.clear();
        bench.tick();
        board.check(accesses.empty() && !bench->slew_valid && !bench->detect && !bench->pn_lock &&
                        bench->status_dwell_count == 0,
                    "reset cycle %llu: RAM accesses %zu, slew %d, detect %d, lock %d, dwell count %u",
                    (unsigned long long)n, accesses.size(), bench->slew_valid, bench->detect, bench->pn_lock,
                    bench->status_dwell_count);
      }
      bench->rst_n = 1;
      ++resets_done;
      model = AcqModel(config);
      stored_samples = 0;
      training_pending = true;
      steps_since_restart = 0;
      line_ready = UINT64_MAX;
      segment_first.clear();
      results_to_check.clear();
      transitions.clear();
      reads_seen.clear();
      last_used_segment = -1;
      last_dwell_count = 0;
      last_decision = 0;
      pending_status_check = -1;
      verify_dwells = verify_crossings = 0;
      search_bin = search_block = 0;
      dwell_offset = 0;
      search_resume = false;
      recentre_offset = 0;
      status_wraps = 0;
      expected_slew = -1;
      expected_bins.clear();
      frame_clear();
      bin_held = false;
      state = kIdle;
      next_state = kPnSearch;
      state_change_at = cycle + 100;
    }

    // SETTING CHANGES IN MID-DWELL
    for (auto it = scheduled_changes.begin(); it != scheduled_changes.end();) {
      if (it->first != cycle) {
        ++it;
        continue;
      }
      board.check(model.dwell_open() && (state == kPnSearch || state == kPnVerify),
                  "cycle %llu change of %s falls outside a dwell", (unsigned long long)cycle, it->second.field.c_str());
      std::printf("cycle %llu in mid-dwell, %u segments in, bin %u: ", (unsigned long long)cycle,
                  model.dwell_segments(), search_bin);
      apply_change(it->second, cycle);
      ++mid_dwell_changes;
      it = scheduled_changes.erase(it);
    }

    // FAST VERIFY TIMEOUT
    if (cycle == timeout_at && state == kPnVerify && fast_mode && state_change_at == UINT64_MAX) {
      next_state = kPnSearch;
      state_change_at = cycle;
      std::printf("cycle %llu fast verify timeout\n", (unsigned long long)cycle);
    }

    // SUPERVISOR
    entry = false;
    if (cycle == state_change_at) {
      leave_state(cycle);
      state = next_state;
      entry = true;
      entry_cycle = cycle;
      state_change_at = UINT64_MAX;
      if (state == kAgcSettle) {
        next_state = kPnSearch;
        state_change_at = cycle + settle_cycles;
      }
      fast_mode = false;
      if (state == kPnVerify) {
        verify_dwells = verify_crossings = 0;
        recentre_offset = 0;
        if (fast_pending) {
          fast_pending = false;
          fast_mode = true;
          fast_drift = 0;
          verify_centre = 0;
          frame_clear();
        }
        if (config.verify_a > 0) recentre_check();
        if (fast_mode && fast_verify_timeout) timeout_at = cycle + fast_verify_timeout;
      }
      if (state == kPnSearch) {
        // A failed verify resumes at the next position, taking back the net delay of its recentres
        if (search_resume && config.code_blocks > 1) {
          const int64_t slew = 4096 - std::max<int64_t>(recentre_offset, 0);
          if (slew > 0) {
            expected_slew = static_cast<int>(slew);
            expected_advance = false;
          }
        }
        if (!search_resume) search_bin = search_block = 0;
        dwell_offset = offset_of_bin(search_bin);
        bin_held = false;
        search_resume = false;
        recentre_offset = 0;
      }
      if (state == kCodePullin) {
        const uint32_t held_length = std::min<uint32_t>(std::max<uint32_t>(config.seg_len, 32), 64);
        piece_length = held_length <= 48 ? held_length : held_length >> 1;
        dwell_pieces = (config.dwell_len ? config.dwell_len : 1) * (held_length <= 48 ? 1 : 2);
        expected_lock = true;
        misses = 0;
        piece_i = piece_q = 0;
        piece_fill = pieces_done = 0;
        holdin_energy = 0;
        holdin_floor = model.floor();
        lock_check_at = static_cast<int64_t>(cycle) + 3;
      }
    }
    if (cycle == abort_at) {
      leave_state(cycle);
      state = kIdle;
      entry = true;
      entry_cycle = cycle;
      fast_mode = false;
      next_state = kPnSearch;
      state_change_at = cycle + 100;
      abort_at = UINT64_MAX;
      ++aborts_done;
      std::printf("cycle %llu IDLE at the %s edge of segment %d\n", (unsigned long long)cycle, abort_edge.c_str(),
                  model.segments());
    }
    if (state == kIdle) {
      frame_clear();
      search_resume = false;
      recentre_offset = 0;
      model.forget_code_span();
      training_pending = true;
      steps_since_restart = 0;
      line_ready = UINT64_MAX;
    }
    bench->ctrl_state = state;
    bench->ctrl_entry = entry;
    bench->ctrl_fast_reacq = fast_mode;
    bench->reacq_window = fast_window;
    bench->coast_rate = static_cast<uint64_t>(coast_rate) & unsigned_max(36);

    // BASEBAND AND REPLICA
    CodegenInputs in;
    in.idle = state == kIdle;
    in.valid = (cycle % 16) == slot_phase;
    in.bin = signed_bits_of(bench->rate_bin, 0, 36);
    in.slew_valid = bench->slew_valid;
    in.slew_advance = bench->slew_advance;
    in.slew_count = bench->slew_count;
    if (in.valid) {
      if (in.idle) {
        signal_acc = 0;
        signal_carry = false;
        signal_position = 2;
      } else {
        if (signal_carry) ++signal_position;
        const uint64_t sum = signal_acc + static_cast<uint64_t>(static_cast<int64_t>(code.chip_rate) + signal_rate_offset);
        signal_carry = (sum >> 48) & 1;
        signal_acc = sum & unsigned_max(48);
      }
      sample_positions.push_back(signal_position);
      const int chip = replica.chip(signal_position - code_delay);
      const double sign = chip ? -1.0 : 1.0;
      const bool verify_faded = faded_verify_dwell && state == kPnVerify && verify_decisions + 1 == faded_verify_dwell;
      carrier_phase += 2.0 * M_PI * frequency / kBasebandRate;
      const double level = verify_faded ? 0.0 : amplitude;
      const double re = level * sign * std::cos(carrier_phase) + noise_sigma * random.gaussian();
      const double im = level * sign * std::sin(carrier_phase) + noise_sigma * random.gaussian();
      in.re = static_cast<int32_t>(saturate_signed(std::llround(re), 12));
      in.im = static_cast<int32_t>(saturate_signed(std::llround(im), 12));
    }
    if (replica.replica().valid && !sample_positions.empty()) {
      word_position = sample_positions.front();
      sample_positions.pop_front();
    }
    const bool slew_accepted = in.slew_valid && !replica.busy() && !in.idle;
    if (verify_forced && in.slew_valid && replica.busy()) ++requests_while_busy;
    if (slew_accepted) {
      ++count.slews;
      const int requested = static_cast<int>(bench->slew_count);
      if (verify_in_slew && !verify_forced && state == kPnSearch && requested == 4096) {
        verify_forced = true;
        next_state = kPnVerify;
        state_change_at = cycle + 1;
        std::printf("cycle %llu PN_VERIFY entered during the block slew\n", (unsigned long long)(cycle + 1));
      }
      if (slew_predicted && state == kPnVerify) {
        double allowed = 0.0;
        const double error = prediction_error(requested, cycle, allowed);
        std::printf("cycle %llu final slew %d half-chips, %.3f from the predicted position (allowed %.3f)\n",
                    (unsigned long long)cycle, requested, error, allowed);
        board.check(std::fabs(error) <= allowed && !bench->slew_advance,
                    "cycle %llu final slew of %d half-chips is %.3f from the predicted position", (unsigned long long)cycle,
                    requested, error);
        predicted_worst = std::max(predicted_worst, std::fabs(error));
        ++predicted_checks;
        slew_predicted = false;
      } else {
        board.check(requested == expected_slew && bench->slew_advance == expected_advance,
                    "cycle %llu slew of %d half-chips (advance %d), expected %d (advance %d)",
                    (unsigned long long)cycle, requested, bench->slew_advance, expected_slew, expected_advance);
      }
      if (state == kPnVerify && !bench->slew_advance) verified_slews.push_back(requested);
      if (state == kPnVerify) frame_net += bench->slew_advance ? -requested : requested;
      if (state == kPnVerify && final_slew_expected) {
        const int64_t span = 2 * static_cast<int64_t>(code.period);
        const int64_t error = requested - replica_lead();
        final_slew_error = ((error % span) + span + span / 2) % span - span / 2;
        final_slew_running = true;
        final_slew_expected = false;
        final_slew_samples = 0;
      }
      if (bench->slew_advance) {
        // The advance skips half-chips, so the window of the next dwell waits for 67 new ones
        steps_since_restart = 4096 - 67;
        line_ready = UINT64_MAX;
      }
      expected_slew = -1;
      expected_advance = false;
    }

    // Replica words enter the engine one cycle after the code generator shows them
    const Replica &word = replica.replica();
    bench->rep_valid = word.valid;
    bench->rep_re = static_cast<uint16_t>(word.re) & 0xfff;
    bench->rep_im = static_cast<uint16_t>(word.im) & 0xfff;
    bench->rep_early = word.early;
    bench->rep_prompt = word.prompt;
    bench->rep_late = word.late;
    bench->rep_shaped = static_cast<uint8_t>(word.shaped);
    bench->rep_step = word.step;
    bench->rep_slewing = word.slewing;
    bench->rep_epoch = word.epoch;
    bench->rep_phase = word.phase;
    bench->slew_busy = replica.busy();
    // Despread prompt three cycles after each replica word while the code is held
    bench->prompt_valid = 0;
    if (word.valid && state >= kCodePullin && cycle > entry_cycle + 200) prompt_at = cycle + 3;
    if (cycle == prompt_at) {
      const bool faded = fade_after && holdin_dwells >= fade_after;
      const double level = faded ? 0.0 : holdin_amplitude;
      const int32_t re = static_cast<int32_t>(
          saturate_signed(std::llround(level * std::cos(carrier_phase) + holdin_noise * random.gaussian()), 16));
      const int32_t im = static_cast<int32_t>(
          saturate_signed(std::llround(level * std::sin(carrier_phase) + holdin_noise * random.gaussian()), 16));
      bench->prompt_valid = 1;
      bench->prompt_re = static_cast<uint16_t>(re);
      bench->prompt_im = static_cast<uint16_t>(im);
      ++prompts;

      piece_i += acq_requantize(re, config.holdin_shift);
      piece_q += acq_requantize(im, config.holdin_shift);
      if (++piece_fill == piece_length) {
        const uint64_t rounding = config.energy_shift > 0 ? (uint64_t(1) << (config.energy_shift - 1)) : 0;
        const uint64_t power = static_cast<uint64_t>(int64_t(piece_i) * piece_i + int64_t(piece_q) * piece_q);
        holdin_energy = std::min<uint64_t>(holdin_energy + ((power + rounding) >> config.energy_shift), 0xffffffffull);
        piece_i = piece_q = 0;
        piece_fill = 0;
        if (++pieces_done == dwell_pieces) {
          const uint64_t threshold =
              std::min<uint64_t>((static_cast<uint64_t>(config.holdin_mult) * holdin_floor) >> 8, 0xffffffffull);
          if (holdin_energy > threshold) {
            misses = 0;
            expected_lock = true;
          } else {
            expected_misses.push_back(cycle);
            ++miss_dwells;
            if (++misses >= (config.holdin_misses ? config.holdin_misses : 1)) expected_lock = false;
          }
          std::printf("hold-in dwell %llu: H %llu threshold %llu misses %u lock %d\n",
                      (unsigned long long)holdin_dwells + 1, (unsigned long long)holdin_energy,
                      (unsigned long long)threshold, misses, expected_lock);
          ++holdin_dwells;
          holdin_energy = 0;
          pieces_done = 0;
          lock_check_at = static_cast<int64_t>(cycle) + 100;
        }
      }
    }
    if (word.valid && !word.slewing) {
      model.stored_sample(word.re, word.im, word.prompt, word.step, word.phase, cycle);
      if (word.step && ++steps_since_restart == 4096) line_ready = cycle;

      // The segment stage registers the word, so it stores this sample one cycle later and completes a
      // segment one cycle before its replay starts
      const uint64_t position = stored_samples++ % length;
      if (abort_armed && position == 0 && abort_edge == "first") {
        abort_at = cycle + 1;
        abort_armed = false;
      } else if (abort_armed && position == 0) {
        abort_segment_open = true;
      } else if (abort_segment_open && position == length - 1) {
        abort_at = cycle + 2;
        abort_armed = abort_segment_open = false;
      }
    }

    accesses.clear();
    bench.tick();
    replica.edge(in);

    // SLEW COMPLETION
    if (busy_before && !replica.busy()) last_slew_end = cycle;
    busy_before = replica.busy();

    // BIN HELD THROUGH A DWELL
    const int64_t bin_now = signed_bits_of(bench->rate_bin, 0, 36);
    if (model.dwell_open() && (state == kPnSearch || state == kPnVerify))
      board.check(bin_now == bin_before_cycle, "cycle %llu bin offset moved from %lld to %lld in mid-dwell",
                  (unsigned long long)cycle, (long long)bin_before_cycle, (long long)bin_now);
    bin_before_cycle = bin_now;

    // REGISTER FILE ACCESSES
    for (const RamAccess &access : accesses) {
      if (access.read) reads_seen.insert({access.instance * 256 + access.read_row, access.cycle});
      if (!access.write) continue;
      ++count.writes;
      const int row = access.write_row, pass = row / 8, pair = row % 8;
      // Each segment keeps its own M, so the write time is matched against the latest few segments
      int segment = -1;
      int64_t last_sample = -1;
      for (int q = model.segments() - 1; q >= 0 && q >= model.segments() - 4; --q) {
        const int64_t end = static_cast<int64_t>(model.segment_end_cycle(q));
        if (end + (pass + 1) * int64_t(model.segment_length(q)) + 12 + 2 * pair == static_cast<int64_t>(access.cycle)) {
          segment = q;
          last_sample = end;
          break;
        }
      }
      if (trace_writes && access.instance == 0)
        std::printf("write inst 0 row %d cycle %llu -> last sample %lld segment %d (segments %d, last end %llu)\n", row,
                    (unsigned long long)access.cycle, (long long)last_sample, segment, model.segments(),
                    model.segments() ? (unsigned long long)model.segment_end_cycle(model.segments() - 1) : 0ull);
      if (!board.check(segment >= 0, "write of instance %d row %d at cycle %llu matches no segment end",
                       access.instance, row, (unsigned long long)access.cycle))
        continue;

      // First write of a segment decides load or add in the model
      if (!segment_first.count(segment)) {
        const bool continues = model.dwell_open() && segment == last_used_segment + 1;
        if (!continues) {
          if (!board.check(!model.dwell_open(), "segment %d starts a dwell while %u of %u segments are done",
                           segment, model.dwell_segments(), config.dwell_len))
            continue;
          // A changed setting raises a request that stays until a training dwell completes
          const uint64_t key = config_key();
          if (key != prior_dwell_key) training_pending = true;
          prior_dwell_key = key;
          model.start_dwell(training_pending, state == kPnVerify, verify_centre, segment);
          const int64_t expected_offset = bin_held ? 0 : dwell_offset;
          board.check(signed_bits_of(bench->rate_bin, 0, 36) == expected_offset,
                      "segment %d starts a %s dwell at bin offset %lld, expected %lld", segment,
                      state == kPnVerify ? "verify" : "search", (long long)signed_bits_of(bench->rate_bin, 0, 36),
                      (long long)expected_offset);

          // The first segment begins after the decision, slew end or state entry
          uint64_t after = entry_cycle;
          if (last_decision > after) after = last_decision;
          if (last_slew_end > after) after = last_slew_end;
          if (line_ready > after) after = line_ready;
          int expected_first = -1;
          for (int q = 0; q < model.segments(); ++q)
            if (model.segment_start_cycle(q) > after) {
              expected_first = q;
              break;
            }
          board.check(expected_first == segment,
                      "dwell starts at segment %d (first sample at cycle %llu), expected segment %d after cycle %llu",
                      segment, (unsigned long long)model.segment_start_cycle(segment), expected_first,
                      (unsigned long long)after);
        }
        segment_first[segment] = !continues;
        last_used_segment = segment;
        ++count.used_segments;
        model.accumulate(segment, !continues);
        if (!model.dwell_open()) {
          const uint32_t bin_before = search_bin;
          results_to_check.push_back(model.last_result());
          transitions.push_back(decide(model.last_result()));
          // A search decision moves the bin at once, verify holds it until the next search entry
          expected_bins.push_back(model.last_result().verify ? bin_before : search_bin);
          if (model.last_result().training) {
            training_pending = false;
            ++training_dwells;
          }
          if (after_abandon) {
            const DwellResult &r = model.last_result();
            if (r.training && r.peak_energy > r.threshold) ++suppressed_detections;
            std::printf("first dwell after the abandoned one: %s, peak %llu threshold %llu\n",
                        r.training ? "training" : "not training", (unsigned long long)r.peak_energy,
                        (unsigned long long)r.threshold);
            after_abandon = false;
          }
        }
      }

      // Cell values and the read that precedes an add
      const bool first = segment_first[segment];
      const bool read_found = reads_seen.erase({access.instance * 256 + row, access.cycle - 3}) != 0;
      board.check(read_found == !first, "instance %d row %d at cycle %llu: read before write %d, expected %d",
                  access.instance, row, (unsigned long long)access.cycle, read_found, !first);
      ++count.reads_checked;
      for (int lane = 0; lane < 2; ++lane) {
        const int k = hypothesis_at(access.instance, row, lane);
        const uint64_t seen = (access.data >> (32 * lane)) & 0xffffffffull;
        // The model holds the state after the whole segment, which is what each write must show
        board.check(seen == model.cell(k), "segment %d hypothesis %d cell %llu expected %llu (%s)", segment, k,
                    (unsigned long long)seen, (unsigned long long)model.cell(k), first ? "load" : "add");
        ++count.cells;
      }
    }
    for (auto it = reads_seen.begin(); it != reads_seen.end();)
      it = (it->second + 8 < cycle) ? (++unexpected_reads, reads_seen.erase(it)) : std::next(it);

    // EVENTS
    if (bench->detect) ++detect_pulses;
    if (bench->verified && slew_predicted) {
      // No request was raised, so the predicted position rounds to zero
      double allowed = 0.0;
      const double error = prediction_error(0, cycle, allowed);
      board.check(std::fabs(error) <= allowed, "cycle %llu no final slew, but the predicted position is %.3f away",
                  (unsigned long long)cycle, error);
      ++predicted_checks;
      slew_predicted = false;
      final_slew_expected = false;
    }
    if (bench->verified) {
      ++verified_pulses;
      if (final_slew_running) {
        final_slew_running = false;
        aligned_residual = replica_lead();
        aligned_seen = true;
      } else if (!aligned_seen) {
        const int64_t span = 2 * static_cast<int64_t>(code.period);
        // The code generator already shows the next word, whose sample still waits in the queue
        const Replica &newest = replica.replica();
        const int64_t position = newest.valid && !sample_positions.empty() ? sample_positions.front() : word_position;
        const int64_t behind = static_cast<int64_t>(newest.phase) - (position - code_delay);
        aligned_residual = ((behind % span) + span + span / 2) % span - span / 2;
        aligned_seen = true;
      }
    }
    if (final_slew_running && in.valid) ++final_slew_samples;

    // HANDOVER AND MISS EVENTS
    board.check(bench->handover_valid == bench->verified, "cycle %llu handover pulse %d with verified %d",
                (unsigned long long)cycle, bench->handover_valid, bench->verified);
    if (bench->handover_valid) {
      ++handover_pulses;
      const int64_t in_use = fast_mode ? coast_rate : offset_of_bin(search_bin);
      const int64_t total = in_use + (residual_valid ? residual : 0);
      const int64_t expected = std::max<int64_t>(std::min<int64_t>(total, rate_limit), -rate_limit - 1);
      last_closed_rate = signed_bits_of(bench->handover_rate, 0, 36);
      std::printf("cycle %llu handover: rate %lld expected %lld (in use %lld, residual %lld over %llu samples%s)\n",
                  (unsigned long long)cycle, (long long)last_closed_rate, (long long)expected, (long long)in_use,
                  (long long)(residual_valid ? residual : 0), (unsigned long long)residual_samples,
                  residual_valid ? "" : ", not added");
      board.check(last_closed_rate == expected, "handover rate %lld expected %lld", (long long)last_closed_rate,
                  (long long)expected);
      if (expect_handover == "residual") {
        // Against the stimulus: the signal runs at the programmed rate plus its offset
        const double error = static_cast<double>(last_closed_rate - signal_rate_offset);
        const double allowed = residual_samples ? handover_tolerance * 281474976710656.0 / residual_samples : 0.0;
        const double chips_per_second = error / 281474976710656.0 * kBasebandRate / 2.0;
        std::printf("closed rate error %.0f (%.3f chip/s), allowed %.0f, positions %llu samples apart\n", error,
                    chips_per_second, allowed, (unsigned long long)residual_samples);
        board.check(residual_valid && std::fabs(error) <= allowed,
                    "closed rate %lld against the stimulus %lld, error %.0f allowed %.0f", (long long)last_closed_rate,
                    (long long)signal_rate_offset, error, allowed);
        ++handover_closed_checks;
      } else if (expect_handover == "rate_in_use") {
        board.check(!residual_valid && last_closed_rate == in_use, "closed rate %lld, expected the rate in use %lld",
                    (long long)last_closed_rate, (long long)in_use);
        ++handover_closed_checks;
      }
      bin_held = true;
    }
    if (bench->pn_miss) {
      ++miss_pulses;
      const bool matched = !expected_misses.empty() && cycle >= expected_misses.front() &&
                           cycle <= expected_misses.front() + 12;
      board.check(matched, "cycle %llu hold-in miss pulse with no missed dwell just before", (unsigned long long)cycle);
      if (!expected_misses.empty()) expected_misses.pop_front();
    }
    while (!expected_misses.empty() && cycle > expected_misses.front() + 12) {
      board.check(false, "hold-in dwell missed at cycle %llu gave no miss pulse",
                  (unsigned long long)expected_misses.front());
      expected_misses.pop_front();
    }
    if (bench->verify_fail) ++fail_pulses;
    if (bench->search_wrap) ++wrap_pulses;

    // DWELL DECISIONS
    const uint32_t dwell_count = bench->status_dwell_count;
    if (dwell_count != last_dwell_count) {
      last_dwell_count = dwell_count;
      last_decision = cycle;
      if (state == kPnVerify) ++verify_decisions;
      if (abort_after && decided_dwells + 1 == abort_after && state == kPnSearch && !aborts_done) abort_armed = true;
      if (board.check(!results_to_check.empty(), "cycle %llu dwell count moved with no dwell finished in the model",
                      (unsigned long long)cycle)) {
        status_expect = results_to_check.front();
        results_to_check.erase(results_to_check.begin());
        if (!status_expect.verify && !expected_bins.empty()) dwell_offset = offset_of_bin(expected_bins.front());
        transition_of_check = transitions.front().transition;
        count.detections += transitions.front().detect;
        count.verify_passes += transitions.front().pass;
        count.verify_fails += transitions.front().fail;
        if (transitions.front().wrap) {
          ++expected_wraps;
          ++status_wraps;
        }
        transitions.erase(transitions.begin());
        pending_status_check = 4;
      }
      ++decided_dwells;
      for (const Change &change : changes)
        if (!change.at_pn_loss && change.dwells == decided_dwells) schedule_change(change, cycle);
    }
    if (pending_status_check >= 0 && pending_status_check-- == 0) {
      const DwellResult &r = status_expect;
      ++count.dwells;
      std::printf("dwell %llu: %s%s, bin after it %u, peak %d energy %llu threshold %llu floor %llu->%llu crossings %u%s\n",
                  (unsigned long long)count.dwells, r.verify ? "verify" : "search", r.training ? " training" : "",
                  expected_bins.empty() ? 0u : expected_bins.front(),
                  r.peak_index, (unsigned long long)r.peak_energy, (unsigned long long)r.threshold,
                  (unsigned long long)r.floor_before, (unsigned long long)r.floor_after, r.cross_count,
                  r.crossed ? " CROSSED" : "");
      board.check(bench->status_peak_index == static_cast<uint32_t>(r.peak_index) &&
                      bench->status_peak_energy == r.peak_energy,
                  "dwell %llu peak %u energy %u, expected %d energy %llu", (unsigned long long)count.dwells,
                  bench->status_peak_index, bench->status_peak_energy, r.peak_index,
                  (unsigned long long)r.peak_energy);
      board.check(bench->status_noise_floor == r.floor_after, "dwell %llu noise floor %u expected %llu",
                  (unsigned long long)count.dwells, bench->status_noise_floor, (unsigned long long)r.floor_after);
      board.check(bench->status_threshold == r.threshold, "dwell %llu threshold %u expected %llu",
                  (unsigned long long)count.dwells, bench->status_threshold, (unsigned long long)r.threshold);
      board.check(bench->status_cross_count == r.cross_count, "dwell %llu crossings %u expected %u",
                  (unsigned long long)count.dwells, bench->status_cross_count, r.cross_count);

      if (reset_after && count.dwells == reset_after) {
        reset_pending = true;
        reset_cycle = cycle + reset_delay;
      }
      if (restart_after && count.dwells == restart_after && state == kPnSearch) {
        state = kIdle;
        training_pending = true;
        next_state = kPnSearch;
        state_change_at = cycle + 100;
      }

      const uint32_t expected_bin = expected_bins.empty() ? 0 : expected_bins.front();
      if (!expected_bins.empty()) expected_bins.erase(expected_bins.begin());
      const int64_t expected_offset = bin_held ? 0 : dwell_offset;
      board.check(signed_bits_of(bench->rate_bin, 0, 36) == expected_offset && bench->status_bin == expected_bin,
                  "dwell %llu (%s) bin %u offset %lld, expected bin %u offset %lld", (unsigned long long)count.dwells,
                  r.verify ? "verify" : "search", bench->status_bin, (long long)signed_bits_of(bench->rate_bin, 0, 36),
                  expected_bin, (long long)expected_offset);
      if (!r.verify) {
        board.check(bench->status_wrap_count == status_wraps, "dwell %llu search restart count %u expected %llu",
                    (unsigned long long)count.dwells, bench->status_wrap_count, (unsigned long long)status_wraps);
        board.check(bench->status_detect_count == count.detections, "dwell %llu detect count %u expected %llu",
                    (unsigned long long)count.dwells, bench->status_detect_count,
                    (unsigned long long)count.detections);
      }
      if (transition_of_check != kIdle) {
        next_state = transition_of_check;
        state_change_at = cycle + 20;
      }
    }
    if (static_cast<int64_t>(cycle) == lock_check_at) {
      ++holdin_checks;
      board.check(bench->pn_lock == expected_lock, "cycle %llu PN lock %d expected %d", (unsigned long long)cycle,
                  bench->pn_lock, expected_lock);
      if (!expected_lock && state >= kCodePullin && !pn_loss_seen) {
        pn_loss_seen = true;
        for (const Change &change : changes)
          if (change.at_pn_loss) schedule_change(change, cycle);
      }
      if (!expected_lock && state >= kCodePullin && fast_entries > 0) {
        --fast_entries;
        fast_pending = true;
        code_delay += fast_jump;
        next_state = kPnVerify;
        state_change_at = cycle + 10;
        std::printf("cycle %llu PN loss, fast reacquisition with the code moved by %lld half-chips\n",
                    (unsigned long long)cycle, (long long)fast_jump);
      }
    }
    if (state < kCodePullin && cycle > entry_cycle + 2)
      board.check(!bench->pn_lock, "cycle %llu PN lock set in state %d", (unsigned long long)cycle, state);
    if (bench->verified && state == kPnVerify) {
      next_state = kCodePullin;
      state_change_at = cycle + 5;
    }
  }

  std::printf("compared %llu cell values in %llu register-file writes (%llu used segments), %llu reads, %llu dwell "
              "results\n",
              (unsigned long long)count.cells, (unsigned long long)count.writes,
              (unsigned long long)count.used_segments, (unsigned long long)count.reads_checked,
              (unsigned long long)count.dwells);
  std::printf("events: detections %llu (pulses %llu), verify passes %llu (pulses %llu), verify fails %llu (pulses "
              "%llu), wraps %llu (pulses %llu), slews %llu, foreign RAM accesses %llu, stray reads %llu\n",
              (unsigned long long)count.detections, (unsigned long long)detect_pulses,
              (unsigned long long)count.verify_passes, (unsigned long long)verified_pulses,
              (unsigned long long)count.verify_fails, (unsigned long long)fail_pulses,
              (unsigned long long)expected_wraps, (unsigned long long)wrap_pulses, (unsigned long long)count.slews,
              (unsigned long long)foreign_accesses, (unsigned long long)unexpected_reads);

  std::printf("hold-in: %llu prompts, %llu dwells, %llu lock checks\n", (unsigned long long)prompts,
              (unsigned long long)holdin_dwells, (unsigned long long)holdin_checks);
  board.check(detect_pulses == count.detections, "detect pulses %llu, model detections %llu",
              (unsigned long long)detect_pulses, (unsigned long long)count.detections);
  board.check(verified_pulses == count.verify_passes, "verified pulses %llu, model passes %llu",
              (unsigned long long)verified_pulses, (unsigned long long)count.verify_passes);
  board.check(fail_pulses == count.verify_fails, "verify fail pulses %llu, model fails %llu",
              (unsigned long long)fail_pulses, (unsigned long long)count.verify_fails);
  board.check(wrap_pulses == expected_wraps, "search wrap pulses %llu, expected %llu",
              (unsigned long long)wrap_pulses, (unsigned long long)expected_wraps);
  board.check(unexpected_reads == 0, "%llu reads not followed by a write", (unsigned long long)unexpected_reads);
  if (expect_lock) {
    // With equal code rates the replica lands exactly on the code. Otherwise the peak of the last verify dwell
    // is up to a half-chip off the stimulus delay at the acceptance, and the code goes on drifting while the
    // slew runs, by the rate offset times its length.
    const double tolerance = signal_rate_offset ? 1.0 : 0.0;
    const double drift = -static_cast<double>(signal_rate_offset) * static_cast<double>(final_slew_samples) /
                         281474976710656.0;
    std::printf("verify slew %d half-chips, off the stimulus delay by %lld at its acceptance; code delay left at "
                "the verified pulse %lld, of which %.2f is drift during %llu samples of slew\n",
                verified_slews.empty() ? 0 : verified_slews.back(), (long long)final_slew_error,
                (long long)aligned_residual, drift, (unsigned long long)final_slew_samples);
    board.check(std::llabs(final_slew_error) <= static_cast<int64_t>(tolerance),
                "the verify slew missed the stimulus delay by %lld half-chips", (long long)final_slew_error);
    board.check(aligned_seen && std::fabs(static_cast<double>(aligned_residual) - drift) <= tolerance,
                "no verified pulse or %lld half-chips left against %.2f of drift", (long long)aligned_residual, drift);
  }

  std::printf("final slews to a predicted position %llu, worst distance %.3f half-chip\n",
              (unsigned long long)predicted_checks, predicted_worst);
  std::printf("handover pulses %llu, closed-rate checks %llu, hold-in misses %llu (pulses %llu)\n",
              (unsigned long long)handover_pulses, (unsigned long long)handover_closed_checks,
              (unsigned long long)miss_dwells, (unsigned long long)miss_pulses);
  board.check(miss_pulses + expected_misses.size() == miss_dwells, "hold-in miss pulses %llu, missed dwells %llu",
              (unsigned long long)miss_pulses, (unsigned long long)miss_dwells);
  if (!expect_handover.empty())
    board.check(handover_closed_checks > 0, "no handover to check against the stimulus");
  if (faded_verify_dwell)
    board.check(verify_decisions >= faded_verify_dwell, "only %llu verify dwells, the faded one is %llu",
                (unsigned long long)verify_decisions, (unsigned long long)faded_verify_dwell);
  std::printf("training dwells %llu, verify recentres %llu, fast verify crossings outside the window %llu\n",
              (unsigned long long)training_dwells, (unsigned long long)recentres, (unsigned long long)fast_rejects);
  if (expect_fast_rejects >= 0)
    board.check(fast_rejects >= static_cast<uint64_t>(expect_fast_rejects),
                "%llu fast verify crossings outside the window, expected at least %lld",
                (unsigned long long)fast_rejects, (long long)expect_fast_rejects);
  if (expect_training >= 0)
    board.check(training_dwells == static_cast<uint64_t>(expect_training), "%llu training dwells, expected %lld",
                (unsigned long long)training_dwells, (long long)expect_training);
  if (verify_in_slew) {
    std::printf("requests raised while the block slew ran: %llu\n", (unsigned long long)requests_while_busy);
    board.check(verify_forced && requests_while_busy == 0 && recentres >= 1,
                "verify entry during the block slew: entered %d, requests while busy %llu, recentres %llu",
                verify_forced, (unsigned long long)requests_while_busy, (unsigned long long)recentres);
  }
  std::printf("abandoned training dwells %llu, training dwells after them with the peak above the threshold %llu, "
              "changes in mid-dwell %llu\n",
              (unsigned long long)abandoned_training, (unsigned long long)suppressed_detections,
              (unsigned long long)mid_dwell_changes);
  board.check(applied_changes == changes.size(), "%llu of %zu setting changes applied",
              (unsigned long long)applied_changes, changes.size());
  if (expect_abandoned_training >= 0)
    board.check(abandoned_training == static_cast<uint64_t>(expect_abandoned_training),
                "%llu abandoned training dwells, expected %lld", (unsigned long long)abandoned_training,
                (long long)expect_abandoned_training);
  if (expect_suppressed >= 0)
    board.check(suppressed_detections == static_cast<uint64_t>(expect_suppressed),
                "%llu training dwells after an abandoned one had the peak above the threshold, expected %lld",
                (unsigned long long)suppressed_detections, (long long)expect_suppressed);
  if (abort_after) {
    std::printf("segment-edge aborts: %llu\n", (unsigned long long)aborts_done);
    board.check(aborts_done == 1, "the abort at a segment edge did not happen");
  }
  if (reset_after) {
    std::printf("resets in mid-dwell: %llu\n", (unsigned long long)resets_done);
    board.check(resets_done == 1, "the reset in mid-dwell did not happen");
  }
  std::printf("checks %llu, mismatches %llu\n", (unsigned long long)board.compared(),
              (unsigned long long)board.mismatches());
  if (board.mismatches()) finish_fail("%llu mismatches", (unsigned long long)board.mismatches());
  if (count.cells == 0) finish_fail("no cell compared");
  std::printf("PASS\n");
  return 0;
}
