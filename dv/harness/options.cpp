#include "options.h"

#include <cstdlib>
#include <fstream>
#include <sstream>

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

bool parse_unsigned(const std::string& text, uint64_t& value) {
  if (text.empty()) return false;
  char* end = nullptr;
  if (text.size() > 2 && text[0] == '0' && (text[1] == 'b' || text[1] == 'B')) {
    value = std::strtoull(text.c_str() + 2, &end, 2);
  } else {
    value = std::strtoull(text.c_str(), &end, 0);
  }
  return end && *end == '\0';
}

bool CaseFile::load(const std::string& path) {
  path_ = path;
  values_.clear();
  std::ifstream file(path);
  ok_ = file.good();
  std::string line;
  while (ok_ && std::getline(file, line)) {
    const size_t hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream fields(line);
    std::string key, value;
    if (fields >> key >> value) values_[key] = value;
  }
  return ok_;
}

std::string CaseFile::text(const std::string& key, const std::string& fallback) const {
  auto found = values_.find(key);
  return found == values_.end() ? fallback : found->second;
}

double CaseFile::number(const std::string& key, double fallback) const {
  auto found = values_.find(key);
  return found == values_.end() ? fallback : std::strtod(found->second.c_str(), nullptr);
}

uint64_t CaseFile::unsigned_value(const std::string& key, uint64_t fallback) const {
  uint64_t value = fallback;
  auto found = values_.find(key);
  if (found != values_.end() && !parse_unsigned(found->second, value)) value = fallback;
  return value;
}

bool lookup_seed(const std::string& seed_file, const std::string& name, uint64_t& seed) {
  CaseFile seeds(seed_file);
  if (!seeds.ok() || !seeds.has(name)) return false;
  return parse_unsigned(seeds.text(name), seed);
}

}  // namespace apd
