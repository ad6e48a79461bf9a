#pragma once

#include <cstdint>

namespace apd {

struct DllConfig {
  uint32_t pull_kp_shift = 29, pull_ki_shift = 15;
  uint32_t track_kp_shift = 26, track_ki_shift = 8;
  uint32_t pull_wide = 3;
  uint32_t settle_len = 64;
  uint32_t settle_thresh = 4096;
  uint32_t aid_ratio = 787411;
  uint32_t corr_shift = 0;
};

enum class DllMode { off, pull, track };

DllMode dll_mode_of_state(int state);

// Updates since the off mode before track mode may narrow, as a power of two
int dll_hold_shift(const DllConfig &config);

// Updates of the wide start at the beginning of pull-in
uint64_t dll_wide_updates(const DllConfig &config);

// Wide gear of an update from the updates since the off mode before it, 0 once the wide start has ended
int dll_wide_gear(const DllConfig &config, uint64_t count);

// Gear of a track update after the hold, from the track updates after the hold before it
int dll_gear(const DllConfig &config, uint64_t ladder_count);

// Inputs present during the cycle that ends at an edge
struct DllInputs {
  int state = 0;
  bool valid = false, slewing = false;
  int32_t re = 0, im = 0;
  int early = 0, late = 0;
  bool hsym = false;
  int32_t doppler = 0;
  bool handover = false;  // closed code rate from acquisition
  int64_t handover_rate = 0;
};

// Discriminator of the shift-subtract unit
int32_t dll_discriminator(uint64_t early_power, uint64_t late_power);

// Cycle model of the code loop, advanced one edge at a time
class DllModel {
 public:
  explicit DllModel(const DllConfig &config) : config_(config) {}

  void edge(const DllInputs &in);

  // Outputs after the latest edge
  int64_t loop() const { return loop_; }
  int64_t aid() const { return aid_; }
  bool settled() const { return settled_; }
  int32_t status_discriminator() const { return status_discriminator_; }
  int64_t status_integrator() const { return status_integrator_; }
  uint64_t updates() const { return updates_; }
  uint64_t pieces() const { return pieces_; }
  uint64_t wide_updates() const { return wide_updates_; }

 private:
  void clear();
  void close_piece();
  void update(DllMode mode, int32_t doppler, uint64_t early_power, uint64_t late_power);

  DllConfig config_;
  uint64_t edge_ = 0;

  int64_t early_re_ = 0, early_im_ = 0, late_re_ = 0, late_im_ = 0;
  uint32_t piece_samples_ = 0;
  uint64_t early_power_ = 0, late_power_ = 0;

  bool close_pending_ = false;
  uint64_t close_edge_ = 0;
  bool busy_ = false;  // an update runs until its outputs change
  uint64_t output_edge_ = 0;

  bool loaded_ = false;  // integrator holds a handover rate
  int64_t integrator_ = 0;
  int64_t committed_integrator_ = 0;  // integrator as the outputs show it
  int64_t smoothed_ = 0;
  uint32_t settle_count_ = 0;
  uint64_t hold_count_ = 0;
  uint64_t ladder_count_ = 0;
  bool engaged_ = false;
  int64_t doppler_ref_ = 0;
  int64_t doppler_sum_ = 0;
  bool doppler_primed_ = false;
  int64_t aid_state_ = 0;

  // Results waiting for the output edge
  int64_t next_loop_ = 0, next_aid_ = 0, next_integrator_ = 0, next_full_integrator_ = 0;
  int32_t next_discriminator_ = 0;
  bool next_settled_ = false;

  int64_t loop_ = 0, aid_ = 0, status_integrator_ = 0;
  int32_t status_discriminator_ = 0;
  bool settled_ = false;
  uint64_t updates_ = 0, pieces_ = 0, wide_updates_ = 0;
};

}  // namespace apd
