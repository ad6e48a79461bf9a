#include "holdin_monitor.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "apd_regs.h"
#include "check.h"

namespace apd {

namespace {

constexpr int kRequantLimit = 7;
constexpr uint64_t kEnergyLimit = 0xffffffffu;

unsigned reset_field(uint32_t reset, uint32_t mask) {
  return static_cast<unsigned>((reset & mask) >> __builtin_ctz(mask));
}

}  // namespace

HoldinSettings holdin_settings(const Plusargs& args) {
  HoldinSettings s;
  s.segment = reset_field(APD_ACQ_SEGMENT_RESET, APD_ACQ_SEGMENT_SEG_LEN_MASK);
  s.dwell = reset_field(APD_ACQ_SEGMENT_RESET, APD_ACQ_SEGMENT_DWELL_LEN_MASK);
  s.input_shift = reset_field(APD_ACQ_SHIFT_RESET, APD_ACQ_SHIFT_INPUT_SHIFT_MASK);
  s.energy_shift = reset_field(APD_ACQ_SHIFT_RESET, APD_ACQ_SHIFT_ENERGY_SHIFT_MASK);
  s.holdin_shift = reset_field(APD_ACQ_HOLDIN_RESET, APD_ACQ_HOLDIN_HOLDIN_SHIFT_MASK);
  s.holdin_mult = reset_field(APD_ACQ_HOLDIN_RESET, APD_ACQ_HOLDIN_HOLDIN_MULT_MASK);
  s.misses = reset_field(APD_ACQ_VERIFY_RESET, APD_ACQ_VERIFY_HOLDIN_MISSES_MASK);
  s.segment = static_cast<unsigned>(args.integer("holdin_seg_len", s.segment));
  s.dwell = static_cast<unsigned>(args.integer("holdin_dwell_len", s.dwell));
  s.holdin_mult = static_cast<unsigned>(args.integer("holdin_mult", s.holdin_mult));
  s.misses = std::max<unsigned>(1, static_cast<unsigned>(args.integer("holdin_misses", s.misses)));
  return s;
}

HoldinMonitor::HoldinMonitor(const HoldinSettings& settings, std::vector<uint8_t> code)
    : settings_(settings), code_(std::move(code)) {
  const double period = static_cast<double>(code_.size());
  for (unsigned index = 0; index < settings_.hypotheses; ++index) {
    offsets_.push_back(std::fmod(61.5 + 0.37 * period * (index + 1), period));
  }
  cell_re_.assign(offsets_.size(), 0);
  cell_im_.assign(offsets_.size(), 0);
  cell_energy_.assign(offsets_.size(), 0);
}

int HoldinMonitor::requantize(int value, unsigned shift) const {
  const int round = shift > 0 ? 1 << (shift - 1) : 0;
  const int shifted = (value + round) >> shift;
  return std::max(-kRequantLimit, std::min(kRequantLimit, shifted));
}

void HoldinMonitor::baseband(int re, int im, double code_position) {
  if (floor_ready_) return;
  const int q_re = requantize(re, settings_.input_shift);
  const int q_im = requantize(im, settings_.input_shift);
  const int64_t period = static_cast<int64_t>(code_.size());
  for (size_t cell = 0; cell < offsets_.size(); ++cell) {
    const int64_t chip = static_cast<int64_t>(std::floor(code_position + offsets_[cell])) % period;
    const int sign = code_[static_cast<size_t>(chip)] ? -1 : 1;
    cell_re_[cell] += sign * q_re;
    cell_im_[cell] += sign * q_im;
  }
  if (++floor_samples_ < settings_.segment) return;

  // SEGMENT END
  floor_samples_ = 0;
  for (size_t cell = 0; cell < offsets_.size(); ++cell) {
    const uint64_t energy =
        static_cast<uint64_t>(cell_re_[cell] * cell_re_[cell] + cell_im_[cell] * cell_im_[cell]);
    cell_energy_[cell] += energy >> settings_.energy_shift;
    cell_re_[cell] = 0;
    cell_im_[cell] = 0;
  }
  if (++floor_segments_ < settings_.dwell) return;
  double sum = 0.0;
  for (uint64_t energy : cell_energy_) sum += static_cast<double>(energy);
  floor_ = sum / static_cast<double>(cell_energy_.size());
  floor_ready_ = true;
  decide();
}

void HoldinMonitor::prompt(int re, int im, double now) {
  piece_re_ += requantize(re, settings_.holdin_shift);
  piece_im_ += requantize(im, settings_.holdin_shift);
  const unsigned piece = settings_.segment <= 48 ? settings_.segment : settings_.segment >> 1;
  if (++piece_samples_ < piece) return;

  // PIECE END
  piece_samples_ = 0;
  const uint64_t piece_energy =
      static_cast<uint64_t>(piece_re_ * piece_re_ + piece_im_ * piece_im_) >> settings_.energy_shift;
  energy_ = std::min(kEnergyLimit, energy_ + piece_energy);
  piece_re_ = 0;
  piece_im_ = 0;
  const unsigned per_dwell = settings_.segment <= 48 ? settings_.dwell : 2 * settings_.dwell;
  if (++pieces_ < per_dwell) return;

  // DWELL END
  // The first dwell can end a few samples before the floor dwell, so it waits for it.
  pieces_ = 0;
  pending_.push_back({static_cast<double>(energy_), now});
  energy_ = 0;
  if (floor_ready_) decide();
}

void HoldinMonitor::decide() {
  const double threshold = std::floor(settings_.holdin_mult * floor_ / 256.0);
  for (const Dwell& dwell : pending_) {
    ++dwells_;
    ratios_.push_back(dwell.energy / floor_);
    ends_.push_back(dwell.end);
    if (dwell.energy > threshold) {
      run_ = 0;
    } else {
      ++run_;
      ++total_misses_;
      longest_run_ = std::max(longest_run_, run_);
    }
  }
  pending_.clear();
}

void HoldinMonitor::report_and_check(double until) const {
  std::string text;
  for (size_t index = 0; index < ratios_.size(); ++index) {
    char item[40];
    std::snprintf(item, sizeof item, " %.3f:%.4f", ends_[index], ratios_[index]);
    text += item;
  }
  Report::get().note("hold-in dwells (end s: H/F), threshold %.4f F:%s", settings_.holdin_mult / 256.0,
                     text.c_str());
  Report::get().note("hold-in: %u dwells up to %.3f s, %u misses, longest run %u (PN loss at %u)",
                     dwells_, until, total_misses_, longest_run_, settings_.misses);
  CHECK(dwells_ >= 1, "no hold-in dwell ended before %.3f s", until);
  CHECK(longest_run_ < settings_.misses, "hold-in missed %u dwells in a row, which drops PN lock",
        longest_run_);
}

}  // namespace apd

namespace apd {

bool handover_start(const Plusargs& args, double& rate_error, double& code_start) {
  const CaseFile file(args.text("handover_case"));
  if (!CHECK(file.ok(), "handover case file %s not found", args.text("handover_case").c_str())) {
    return false;
  }
  const double sign = args.number("handover_sign", 1.0) < 0.0 ? -1.0 : 1.0;
  rate_error = sign * file.number("rate_error", 0.0);
  code_start = -sign * file.number("code_start", 0.0);
  Report::get().note("pull-in starts %+.2f chip/s and %+.3f chip off the received code", rate_error,
                     -code_start);
  return true;
}

}  // namespace apd
