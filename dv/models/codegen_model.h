#pragma once

#include <cstdint>
#include <vector>

namespace apd {

struct CodegenConfig {
  uint64_t chip_rate = 0;  // 48 bits
  uint32_t lfsr1_taps = 0, lfsr1_init = 0, lfsr1_len = 0;
  uint32_t lfsr2_taps = 0, lfsr2_init = 0, lfsr2_len = 0;
  bool gold = false;
  uint32_t period = 3;
};

// Inputs present during the cycle that ends at an edge
struct CodegenInputs {
  bool idle = true;
  bool valid = false;
  int32_t re = 0, im = 0;
  int64_t bin = 0, loop = 0, aid = 0;  // 36-bit signed offsets
  bool slew_valid = false;
  bool slew_advance = false;
  uint32_t slew_count = 0;
  bool coast = false;  // fast_reacq and coast both set
  bool locks_held = false;
  bool search = false;  // PN_SEARCH, which restarts the coast mean like IDLE
};

struct Replica {
  bool valid = false;
  int32_t re = 0, im = 0;
  int early = 0, prompt = 0, late = 0;
  int32_t shaped = 0;
  bool step = false;
  bool slewing = false;
  bool epoch = false;
  uint32_t phase = 0;
  bool idle_sample = false;  // sample taken in IDLE
  int64_t offset = 0;        // offset[n] of this sample
  uint64_t nco_phase = 0;    // acc[n] of this sample
};

// Configuration as the unit takes it: lengths above 19 as 19, periods below 3 as 3
CodegenConfig effective_config(const CodegenConfig &config);

// Code chips of one period from the LFSR definition
std::vector<uint8_t> lfsr_code(const CodegenConfig &config);

// Chip-edge table T[0..63] from the front-end chain response
std::vector<int32_t> chip_edge_table();

// Cycle model of the code generator, advanced one edge at a time
class CodegenModel {
 public:
  explicit CodegenModel(const CodegenConfig &config);

  void edge(const CodegenInputs &in);

  // Outputs after the latest edge
  bool busy() const { return active_; }
  const Replica &replica() const { return output_; }
  uint32_t status_code_chip() const { return status_chip_; }
  int64_t status_rate_offset() const { return status_offset_; }
  int64_t coast_rate() const { return coast_rate_; }
  uint64_t coast_mean_samples() const { return mean_samples_; }

  // Accounting
  uint64_t absorbed() const { return absorbed_; }
  uint64_t advance_steps() const { return advance_steps_; }
  uint64_t accepted_slews() const { return accepted_; }
  const std::vector<uint8_t> &code() const { return code_; }
  int chip(int64_t half_chip) const;
  int32_t shaped_at(uint32_t h, uint64_t phase) const { return shaped_value(h, phase); }

 private:
  void restart();
  int32_t shaped_value(uint32_t h, uint64_t phase) const;

  CodegenConfig config_;
  std::vector<uint8_t> code_;
  std::vector<int32_t> table_;
  uint32_t half_chip_length_ = 0;
  uint32_t half_chips_ = 0;  // 2P

  uint32_t h_ = 2;
  uint64_t acc_ = 0;
  bool carry_ = false;  // step[n] waiting for the apply edge of sample n
  bool active_ = false;
  bool advance_ = false;
  uint32_t remaining_ = 0;
  uint32_t previous_chip_ = 1;

  Replica stage_;   // formed at the apply edge, shown one edge later
  Replica output_;
  uint32_t status_chip_ = 1;
  int64_t status_offset_ = 0;

  uint64_t absorbed_ = 0, advance_steps_ = 0, accepted_ = 0;
  uint64_t edges_ = 0;  // edges since reset
  // Mean of the applied rate in 2^-20 units of the offset, and a sample on its way into it
  int64_t mean_ = 0;
  uint64_t mean_count_ = 0;
  bool mean_pending_ = false;
  uint64_t mean_edge_ = 0;
  int64_t mean_sample_ = 0;
  int64_t coast_rate_ = 0;
  uint64_t mean_samples_ = 0;
};

// Advance steps wait until the edge distances exist after reset
constexpr uint64_t kCodegenAdvanceReadyEdge = 10;

// The coast mean takes a sample this many edges after its apply edge, and shows it one edge later
constexpr uint64_t kCoastMeanDelay = 9;
constexpr int kCoastMeanFloor = 20;  // weight 2^-20 from 2^20 samples on

}  // namespace apd
