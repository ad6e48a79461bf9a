#pragma once

#include <cstdint>
#include <map>
#include <string>

namespace apd {

// Plusargs of the form +key=value or +flag
class Plusargs {
 public:
  Plusargs(int argc, char** argv);

  bool has(const std::string& key) const { return values_.count(key) != 0; }
  std::string text(const std::string& key, const std::string& fallback = "") const;
  double number(const std::string& key, double fallback) const;
  int64_t integer(const std::string& key, int64_t fallback) const;

 private:
  std::map<std::string, std::string> values_;
};

// Text file of "name value" lines; '#' starts a comment
class CaseFile {
 public:
  CaseFile() = default;
  explicit CaseFile(const std::string& path) { load(path); }

  bool load(const std::string& path);
  bool ok() const { return ok_; }
  const std::string& path() const { return path_; }

  bool has(const std::string& key) const { return values_.count(key) != 0; }
  std::string text(const std::string& key, const std::string& fallback = "") const;
  double number(const std::string& key, double fallback) const;
  uint64_t unsigned_value(const std::string& key, uint64_t fallback) const;

 private:
  std::map<std::string, std::string> values_;
  std::string path_;
  bool ok_ = false;
};

// Parses decimal, 0x hexadecimal or 0b binary
bool parse_unsigned(const std::string& text, uint64_t& value);

// Looks a named seed up in the seed file. Returns false if either is missing.
bool lookup_seed(const std::string& seed_file, const std::string& name, uint64_t& seed);

}  // namespace apd
