#pragma once

#include <cctype>
#include <cstdint>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <string>

namespace apd {

// Parses decimal, 0x hexadecimal or 0b binary, and fails on anything left over
inline bool parse_unsigned(const std::string &text, uint64_t &value) {
  if (text.empty()) return false;
  char *end = nullptr;
  if (text.size() > 2 && text[0] == '0' && (text[1] == 'b' || text[1] == 'B')) {
    value = std::strtoull(text.c_str() + 2, &end, 2);
  } else {
    value = std::strtoull(text.c_str(), &end, 0);
  }
  return end && *end == '\0';
}

// Text file of "key value" lines. The value is the rest of the line, and '#' starts a comment.
class CaseFile {
 public:
  CaseFile() = default;
  explicit CaseFile(const std::string &path) { load(path); }

  bool load(const std::string &path) {
    path_ = path;
    values_.clear();
    std::ifstream in(path);
    ok_ = in.good();
    std::string line;
    while (ok_ && std::getline(in, line)) {
      const size_t hash = line.find('#');
      if (hash != std::string::npos) line.erase(hash);
      std::istringstream fields(line);
      std::string key, value;
      if (!(fields >> key)) continue;
      std::getline(fields >> std::ws, value);
      while (!value.empty() && std::isspace(static_cast<unsigned char>(value.back()))) {
        value.pop_back();
      }
      values_[key] = value;
    }
    return ok_;
  }

  bool ok() const { return ok_; }
  const std::string &path() const { return path_; }
  bool has(const std::string &key) const { return values_.count(key) != 0; }

  std::string text(const std::string &key, const std::string &fallback = "") const {
    auto found = values_.find(key);
    return found == values_.end() ? fallback : found->second;
  }

  double real(const std::string &key, double fallback = 0.0) const {
    auto found = values_.find(key);
    return found == values_.end() ? fallback : std::strtod(found->second.c_str(), nullptr);
  }
  double number(const std::string &key, double fallback) const { return real(key, fallback); }

  // Decimal or 0x hexadecimal with an optional minus sign
  int64_t integer(const std::string &key, int64_t fallback = 0) const {
    auto found = values_.find(key);
    return found == values_.end() ? fallback : parse_integer(found->second);
  }

  uint64_t unsigned_integer(const std::string &key, uint64_t fallback = 0) const {
    auto found = values_.find(key);
    return found == values_.end() ? fallback : static_cast<uint64_t>(parse_integer(found->second));
  }

  // As unsigned_integer with 0b binary too, and the fallback for a value that does not parse
  uint64_t unsigned_value(const std::string &key, uint64_t fallback) const {
    uint64_t value = fallback;
    auto found = values_.find(key);
    if (found != values_.end() && !parse_unsigned(found->second, value)) value = fallback;
    return value;
  }

  static int64_t parse_integer(const std::string &text) {
    const bool negative = !text.empty() && text[0] == '-';
    const char *digits = text.c_str() + (negative ? 1 : 0);
    const uint64_t magnitude = std::strtoull(digits, nullptr, 0);
    return negative ? -static_cast<int64_t>(magnitude) : static_cast<int64_t>(magnitude);
  }

 private:
  std::map<std::string, std::string> values_;
  std::string path_;
  bool ok_ = false;
};

}  // namespace apd
