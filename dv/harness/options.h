#pragma once

#include <cstdint>
#include <map>
#include <string>

#include "case_file.h"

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

// Looks a named seed up in the seed file. Returns false if either is missing.
bool lookup_seed(const std::string& seed_file, const std::string& name, uint64_t& seed);

}  // namespace apd
