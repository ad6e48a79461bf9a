#pragma once

#include <verilated.h>

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

#include "case_file.h"

namespace apd {

inline void finish_fail(const char *format, ...) {
  char reason[512];
  va_list args;
  va_start(args, format);
  vsnprintf(reason, sizeof reason, format, args);
  va_end(args);
  std::printf("FAIL: %s\n", reason);
  std::fflush(stdout);
  std::exit(1);
}

// Reads +name=value from the command line
inline std::string plusarg(VerilatedContext &context, const std::string &name, const std::string &fallback = "") {
  const std::string prefix = name + "=";
  const char *match = context.commandArgsPlusMatch(prefix.c_str());
  if (!match || !*match) return fallback;
  return std::string(match).substr(prefix.size() + 1);
}

// Loads the case file named by +case=, which every test must give
inline CaseFile load_case(VerilatedContext &context) {
  CaseFile cases;
  const std::string path = plusarg(context, "case");
  if (path.empty()) finish_fail("no +case= plusarg");
  if (!cases.load(path)) finish_fail("cannot read case file %s", path.c_str());
  return cases;
}

// Clock, reset and cycle watchdog around one Verilated top
template <class Top>
class Bench {
 public:
  Bench(VerilatedContext &context, uint64_t watchdog_cycles)
      : context_(context), top_(new Top(&context_)), watchdog_(watchdog_cycles) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
  }

  ~Bench() { top_->final(); }

  Top *operator->() { return top_.get(); }

  // One rising edge. Inputs set before the call are sampled at this edge, and outputs read
  // after it show the registers it loaded.
  void tick() {
    // Settle the new inputs with the clock low first, so that sampled values ($past) see them
    top_->eval();
    top_->clk = 1;
    top_->eval();
    context_.timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_.timeInc(1);
    ++cycle_;
    if (cycle_ > watchdog_) finish_fail("watchdog expired after %llu cycles", (unsigned long long)watchdog_);
    if (context_.gotFinish()) finish_fail("simulation stopped at cycle %llu ($finish or assertion)", (unsigned long long)cycle_);
  }

  void reset(int cycles = 8) {
    top_->rst_n = 0;
    for (int i = 0; i < cycles; ++i) tick();
    top_->rst_n = 1;
  }

 private:
  VerilatedContext &context_;
  std::unique_ptr<Top> top_;
  uint64_t watchdog_;
  uint64_t cycle_ = 0;
};

// Counts comparisons and prints the first few mismatches
class Scoreboard {
 public:
  explicit Scoreboard(int report_limit = 10) : report_limit_(report_limit) {}

  bool check(bool ok, const char *format, ...) {
    ++compared_;
    if (ok) return true;
    if (++mismatches_ <= report_limit_) {
      va_list args;
      va_start(args, format);
      std::printf("mismatch: ");
      std::vprintf(format, args);
      std::printf("\n");
      va_end(args);
    }
    return false;
  }

  uint64_t compared() const { return compared_; }
  uint64_t mismatches() const { return mismatches_; }

 private:
  int report_limit_;
  uint64_t compared_ = 0;
  uint64_t mismatches_ = 0;
};

}  // namespace apd
