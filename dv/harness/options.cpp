#include "options.h"

#include <cstdlib>

namespace apd {

Plusargs::Plusargs(int argc, char** argv) {
  for (int index = 1; index < argc; ++index) {
    std::string arg = argv[index];
    if (arg.size() < 2 || arg[0] != '+') continue;
    const size_t equals = arg.find('=');
    if (equals == std::string::npos) {
      values_[arg.substr(1)] = "1";
    } else {
      values_[arg.substr(1, equals - 1)] = arg.substr(equals + 1);
    }
  }
}

std::string Plusargs::text(const std::string& key, const std::string& fallback) const {
  auto found = values_.find(key);
  return found == values_.end() ? fallback : found->second;
}

double Plusargs::number(const std::string& key, double fallback) const {
  auto found = values_.find(key);
  return found == values_.end() ? fallback : std::strtod(found->second.c_str(), nullptr);
}

int64_t Plusargs::integer(const std::string& key, int64_t fallback) const {
  auto found = values_.find(key);
  return found == values_.end() ? fallback : std::strtoll(found->second.c_str(), nullptr, 0);
}

bool lookup_seed(const std::string& seed_file, const std::string& name, uint64_t& seed) {
  CaseFile seeds(seed_file);
  if (!seeds.ok() || !seeds.has(name)) return false;
  return parse_unsigned(seeds.text(name), seed);
}

}  // namespace apd
