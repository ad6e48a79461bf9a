#include "check.h"

#include <cstdio>
#include <vector>

namespace apd {

namespace {

std::string format_text(const char* format, va_list args) {
  va_list copy;
  va_copy(copy, args);
  const int length = std::vsnprintf(nullptr, 0, format, copy);
  va_end(copy);
  if (length <= 0) return std::string();
  std::vector<char> buffer(length + 1);
  std::vsnprintf(buffer.data(), buffer.size(), format, args);
  return std::string(buffer.data(), length);
}

}  // namespace

Report& Report::get() {
  static Report instance;
  return instance;
}

bool Report::check(bool condition, const char* file, int line, const char* format, ...) {
  ++checks_;
  if (condition) return true;
  va_list args;
  va_start(args, format);
  std::string message = format_text(format, args);
  va_end(args);
  std::printf("check failed (%s:%d): %s\n", file, line, message.c_str());
  record_failure(message);
  return false;
}

void Report::fail(const char* format, ...) {
  ++checks_;
  va_list args;
  va_start(args, format);
  std::string message = format_text(format, args);
  va_end(args);
  std::printf("error: %s\n", message.c_str());
  record_failure(message);
}

void Report::note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::string message = format_text(format, args);
  va_end(args);
  std::printf("%s\n", message.c_str());
  std::fflush(stdout);
}

void Report::record_failure(const std::string& message) {
  if (failures_ == 0) first_failure_ = message;
  ++failures_;
  std::fflush(stdout);
}

int Report::finish() {
  if (finished_) return failures_ ? 1 : 0;
  finished_ = true;

  // A test that checked nothing proves nothing
  if (checks_ == 0) record_failure("no check was run");

  std::printf("checks: %llu, failures: %llu\n", static_cast<unsigned long long>(checks_),
              static_cast<unsigned long long>(failures_));
  if (failures_ == 0) {
    std::printf("PASS\n");
  } else {
    std::printf("FAIL: %s\n", first_failure_.c_str());
  }
  std::fflush(stdout);
  return failures_ ? 1 : 0;
}

}  // namespace apd
