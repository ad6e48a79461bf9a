#pragma once

#include <cstdint>

namespace apd {

struct ApbTransfer {
  uint32_t address = 0;
  uint32_t data = 0;  // write data, or read data once done
  bool write = false;
  uint8_t strobe = 0xf;
  uint8_t prot = 0;
  bool error = false;      // PSLVERR in the completing cycle
  uint32_t wait_states = 0;
  bool timed_out = false;
};

// APB4 master on the apb_* pins of a Verilated model. drive() sets the pins
// for the coming rising edge and sample() looks at the slave outputs just
// before that edge, after the model has settled on the driven pins.
template <class Dut>
class ApbMaster {
 public:
  explicit ApbMaster(Dut& dut, uint32_t max_wait_states = 1000)
      : dut_(dut), max_wait_states_(max_wait_states) {}

  bool busy() const { return phase_ != Phase::idle; }
  const ApbTransfer& last() const { return current_; }
  uint64_t completed() const { return completed_; }

  void start(const ApbTransfer& transfer) {
    current_ = transfer;
    current_.error = false;
    current_.wait_states = 0;
    current_.timed_out = false;
    phase_ = Phase::setup;
  }

  void start_read(uint32_t address) {
    ApbTransfer transfer;
    transfer.address = address;
    start(transfer);
  }

  void start_write(uint32_t address, uint32_t data, uint8_t strobe = 0xf) {
    ApbTransfer transfer;
    transfer.address = address;
    transfer.data = data;
    transfer.write = true;
    transfer.strobe = strobe;
    start(transfer);
  }

  // Drops a transfer in flight, as a bus reset would
  void abort() { phase_ = Phase::idle; }

  void drive() {
    if (phase_ == Phase::idle) {
      dut_.apb_psel = 0;
      dut_.apb_penable = 0;
      return;
    }
    dut_.apb_psel = 1;
    dut_.apb_penable = phase_ == Phase::access ? 1 : 0;
    dut_.apb_paddr = current_.address;
    dut_.apb_pwrite = current_.write ? 1 : 0;
    dut_.apb_pwdata = current_.write ? current_.data : 0;
    dut_.apb_pstrb = current_.write ? current_.strobe : 0;
    dut_.apb_pprot = current_.prot;
  }

  // Returns true in the cycle a transfer completes
  bool sample() {
    if (phase_ == Phase::setup) {
      phase_ = Phase::access;
      return false;
    }
    if (phase_ != Phase::access) return false;
    if (!dut_.apb_pready) {
      if (++current_.wait_states > max_wait_states_) {
        current_.timed_out = true;
        phase_ = Phase::idle;
        return true;
      }
      return false;
    }
    current_.error = dut_.apb_pslverr != 0;
    if (!current_.write) current_.data = dut_.apb_prdata;
    phase_ = Phase::idle;
    ++completed_;
    return true;
  }

 private:
  enum class Phase { idle, setup, access };

  Dut& dut_;
  uint32_t max_wait_states_;
  Phase phase_ = Phase::idle;
  ApbTransfer current_;
  uint64_t completed_ = 0;
};

}  // namespace apd
