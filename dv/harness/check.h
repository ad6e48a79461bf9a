#pragma once

#include <chrono>
#include <ctime>
#include <cstdarg>
#include <cstdint>
#include <string>

namespace apd {

// Counts checks and failures. finish() prints the summary and the final
// PASS or FAIL line and returns the exit code.
class Report {
 public:
  static Report& get();

  bool check(bool condition, const char* file, int line, const char* format, ...)
      __attribute__((format(printf, 5, 6)));
  void fail(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));

  uint64_t checks() const { return checks_; }
  uint64_t failures() const { return failures_; }
  bool failed() const { return failures_ != 0; }

  int finish();

 private:
  void record_failure(const std::string& message);

  uint64_t checks_ = 0;
  uint64_t failures_ = 0;
  std::string first_failure_;
  bool finished_ = false;
};

// Fails the test once a cycle budget is spent
class Watchdog {
 public:
  explicit Watchdog(uint64_t limit = 0) : limit_(limit) {}
  void arm(uint64_t limit) { limit_ = limit; }
  uint64_t limit() const { return limit_; }
  bool expired(uint64_t cycle) const { return limit_ != 0 && cycle >= limit_; }

 private:
  uint64_t limit_;
};

// Wall and processor time against simulated cycles. The processor figure
// is the one to quote on a shared, loaded machine.
class SpeedMeter {
 public:
  SpeedMeter() : start_(std::chrono::steady_clock::now()), cpu_start_(std::clock()) {}
  double seconds() const {
    return std::chrono::duration<double>(std::chrono::steady_clock::now() - start_).count();
  }
  double cpu_seconds() const {
    return static_cast<double>(std::clock() - cpu_start_) / CLOCKS_PER_SEC;
  }
  double rate(uint64_t cycles) const {
    const double elapsed = seconds();
    return elapsed > 0.0 ? cycles / elapsed : 0.0;
  }
  double cpu_rate(uint64_t cycles) const {
    const double elapsed = cpu_seconds();
    return elapsed > 0.0 ? cycles / elapsed : 0.0;
  }

 private:
  std::chrono::steady_clock::time_point start_;
  std::clock_t cpu_start_;
};

}  // namespace apd

#define CHECK(condition, ...) \
  apd::Report::get().check(static_cast<bool>(condition), __FILE__, __LINE__, __VA_ARGS__)

#define CHECK_EQ(actual, expected, what)                                                    \
  apd::Report::get().check((actual) == (expected), __FILE__, __LINE__,                      \
                           "%s: got 0x%llx, expected 0x%llx", what,                         \
                           static_cast<unsigned long long>(actual),                         \
                           static_cast<unsigned long long>(expected))
