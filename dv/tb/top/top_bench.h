#pragma once

#include <cstdint>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vapd_top.h"
#include "apb_master.h"
#include "axis_sink.h"
#include "check.h"
#include "if_generator.h"
#include "verilated.h"

namespace apd {

// Thrown when the cycle budget runs out
struct WatchdogExpired : std::runtime_error {
  explicit WatchdogExpired(const std::string& what) : std::runtime_error(what) {}
};

// The full receiver with its ADC stimulus, APB master and stream sink
class TopBench {
 public:
  TopBench(VerilatedContext* context, const SignalConfig& signal, std::vector<uint8_t> code,
           uint64_t seed);
  ~TopBench();

  Vapd_top& dut() { return *dut_; }
  IfGenerator& generator() { return *generator_; }
  ApbMaster<Vapd_top>& apb() { return apb_; }
  AxisSink<Vapd_top>& axis() { return axis_; }
  Watchdog& watchdog() { return watchdog_; }
  uint64_t cycle() const { return cycle_; }

  // One clk period. Hooks see the pins before the rising edge.
  void tick();
  void run(uint64_t cycles);

  // rst_n for the coming cycles
  void set_reset(bool asserted) { reset_asserted_ = asserted; }
  bool reset_asserted() const { return reset_asserted_; }
  void hardware_reset(unsigned cycles);

  // Blocking APB transfers
  uint32_t read(uint32_t address, bool* error = nullptr);
  bool write(uint32_t address, uint32_t data, uint8_t strobe = 0xf);
  const ApbTransfer& last_transfer() const { return apb_.last(); }

  // Called every cycle before the edge, after sampling the handshakes
  void set_monitor(void (*monitor)(TopBench&, void*), void* context) {
    monitor_ = monitor;
    monitor_context_ = context;
  }

  void set_tick_input(bool level) { tick_level_ = level; }

  double cycles_per_second() const { return speed_.rate(cycle_); }
  double wall_seconds() const { return speed_.seconds(); }
  void print_speed() const;

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vapd_top> dut_;
  std::unique_ptr<IfGenerator> generator_;
  ApbMaster<Vapd_top> apb_;
  AxisSink<Vapd_top> axis_;
  Watchdog watchdog_;
  SpeedMeter speed_;
  uint64_t cycle_ = 0;
  bool reset_asserted_ = true;
  bool tick_level_ = false;
  void (*monitor_)(TopBench&, void*) = nullptr;
  void* monitor_context_ = nullptr;
};

}  // namespace apd
