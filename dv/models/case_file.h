#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>
#include <string>

namespace apd {

// Reads "key value" lines; '#' starts a comment
class CaseFile {
 public:
  bool load(const std::string &path) {
    std::ifstream in(path);
    if (!in) return false;
    path_ = path;
    std::string line;
    while (std::getline(in, line)) {
      const auto hash = line.find('#');
      if (hash != std::string::npos) line.erase(hash);
      std::istringstream fields(line);
      std::string key, value;
      if (!(fields >> key)) continue;
      std::getline(fields >> std::ws, value);
      while (!value.empty() && isspace(static_cast<unsigned char>(value.back()))) value.pop_back();
      values_[key] = value;
    }
    return true;
  }

  bool has(const std::string &key) const { return values_.count(key) != 0; }
  const std::string &path() const { return path_; }

  std::string text(const std::string &key, const std::string &fallback = "") const {
    auto it = values_.find(key);
    return it == values_.end() ? fallback : it->second;
  }

  // Accepts decimal, 0x hex and a leading minus sign
  int64_t integer(const std::string &key, int64_t fallback = 0) const {
    auto it = values_.find(key);
    if (it == values_.end()) return fallback;
    return parse_integer(it->second);
  }

  uint64_t unsigned_integer(const std::string &key, uint64_t fallback = 0) const {
    auto it = values_.find(key);
    if (it == values_.end()) return fallback;
    return static_cast<uint64_t>(parse_integer(it->second));
  }

  double real(const std::string &key, double fallback = 0.0) const {
    auto it = values_.find(key);
    if (it == values_.end()) return fallback;
    return std::strtod(it->second.c_str(), nullptr);
  }

  static int64_t parse_integer(const std::string &text) {
    const bool negative = !text.empty() && text[0] == '-';
    const char *digits = text.c_str() + (negative ? 1 : 0);
    const uint64_t magnitude = std::strtoull(digits, nullptr, 0);
    return negative ? -static_cast<int64_t>(magnitude) : static_cast<int64_t>(magnitude);
  }

 private:
  std::string path_;
  std::map<std::string, std::string> values_;
};

}  // namespace apd
