#pragma once

#include <cstdint>
#include <string>

#include "options.h"
#include "pn_code.h"
#include "if_generator.h"

class VerilatedContext;

namespace apd {

struct TestSetup {
  std::string name;
  uint64_t seed = 0;
  CodeSpec code;
  SignalConfig signal;
  CaseFile registers;    // REGISTER.FIELD value lines
  uint64_t max_cycles = 0;
  size_t symbols = 2000;  // soft symbols checked after alignment
  double ready_probability = 0.5;
  int64_t max_symbol_errors = -1;  // below zero, set from the stimulus Es/N0
  bool verbose = false;  // status dump at every state change
};

bool load_setup(const Plusargs& args, const std::string& cases, uint64_t seed, TestSetup& setup,
                std::string& error);

void test_chain(VerilatedContext* context, const TestSetup& setup, bool overflow);
void test_reset(VerilatedContext* context, const TestSetup& setup, bool soft);
void test_apb_basic(VerilatedContext* context, const TestSetup& setup);

}  // namespace apd
