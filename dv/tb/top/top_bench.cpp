#include "top_bench.h"

#include <cstdio>

namespace apd {

namespace {

constexpr uint64_t kPowerOnQuietCycles = 4;

}  // namespace

TopBench::TopBench(VerilatedContext* context, const SignalConfig& signal, std::vector<uint8_t> code,
                   uint64_t seed)
    : context_(context),
      dut_(new Vapd_top(context, "top")),
      generator_(new IfGenerator(signal, std::move(code), seed)),
      apb_(*dut_),
      axis_(*dut_, seed, 1.0) {
  dut_->clk = 0;
  dut_->adc_sample = 0;
  dut_->apb_psel = 0;
  dut_->apb_penable = 0;
  dut_->apb_pwrite = 0;
  dut_->apb_paddr = 0;
  dut_->apb_pwdata = 0;
  dut_->apb_pstrb = 0;
  dut_->apb_pprot = 0;
  dut_->axis_tready = 0;
  dut_->tick = 0;

  // The synchronized resets start from random flops, and an internal reset
  // that starts low sees no falling edge. Checkers therefore stay off for
  // the first clock edges of the power-on reset.
  context_->assertOn(false);
  dut_->rst_n = 1;
  dut_->eval();
  dut_->rst_n = 0;
  dut_->eval();
}

TopBench::~TopBench() { dut_->final(); }

void TopBench::tick() {
  if (watchdog_.expired(cycle_)) {
    throw WatchdogExpired("cycle watchdog expired at " + std::to_string(cycle_) + " cycles");
  }

  // INPUTS FOR THIS CYCLE
  const int sample = generator_->next(dut_->vga_gain);
  dut_->adc_sample = static_cast<uint16_t>(sample) & 0xfffu;
  dut_->rst_n = reset_asserted_ ? 0 : 1;
  dut_->tick = tick_level_ ? 1 : 0;
  apb_.drive();
  axis_.drive();

  // SETTLE, SAMPLE HANDSHAKES, EDGE
  dut_->clk = 0;
  dut_->eval();
  apb_.sample();

  // The stream is only watched out of reset, because the outputs start from random values
  // until the first edge with rst_n low.
  if (reset_asserted_) {
    axis_.forget();
  } else {
    axis_.sample(cycle_);
  }
  if (monitor_) monitor_(*this, monitor_context_);
  context_->timeInc(1);
  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  ++cycle_;
  if (cycle_ == kPowerOnQuietCycles) context_->assertOn(true);
}

void TopBench::run(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles; ++count) tick();
}

void TopBench::hardware_reset(unsigned cycles) {
  apb_.abort();
  axis_.forget();
  set_reset(true);
  run(cycles);
  set_reset(false);
}

uint32_t TopBench::read(uint32_t address, bool* error) {
  apb_.start_read(address);
  while (apb_.busy()) tick();
  if (apb_.last().timed_out) Report::get().fail("APB read of 0x%03x timed out", address);
  if (error) *error = apb_.last().error;
  return apb_.last().data;
}

bool TopBench::write(uint32_t address, uint32_t data, uint8_t strobe) {
  apb_.start_write(address, data, strobe);
  while (apb_.busy()) tick();
  if (apb_.last().timed_out) Report::get().fail("APB write of 0x%03x timed out", address);
  return !apb_.last().error;
}

void TopBench::print_speed() const {
  std::printf("simulated %llu clk cycles in %.1f s wall, %.1f s processor: %.0f cycles/s wall, "
              "%.0f cycles/s processor\n",
              static_cast<unsigned long long>(cycle_), speed_.seconds(), speed_.cpu_seconds(),
              speed_.rate(cycle_), speed_.cpu_rate(cycle_));
  std::fflush(stdout);
}

}  // namespace apd
