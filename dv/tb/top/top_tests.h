#pragma once

#include <cstdint>
#include <string>

#include "options.h"
#include "pn_code.h"
#include "if_generator.h"

class VerilatedContext;

namespace apd {

class ChainDriver;
class TopBench;

struct TestSetup {
  std::string name;
  uint64_t seed = 0;
  CodeSpec code;
  SignalConfig signal;
  std::string profile = "strong_signal";  // base register set, "reset" for the reset values
  CaseFile registers;    // REGISTER.FIELD value lines
  uint64_t max_cycles = 0;
  size_t symbols = 2000;  // soft symbols checked after alignment
  double ready_probability = 0.5;
  int64_t max_symbol_errors = -1;  // below zero, set from the stimulus Es/N0
  bool verbose = false;  // status dump at every state change

  // TRACKING RUNS
  double if_offset = 0.0;        // Hz added to the programmed IF word
  double measure_cn0 = 0.0;      // dB-Hz once in DATA_VALID, 0 keeps the stimulus level
  CaseFile track_registers;      // run-time fields applied once in DATA_VALID
  size_t settle_symbols = 1000;  // taken after the change, before the count starts
  double fade_seconds = 0.0;     // total signal fade in DATA_VALID
};

bool load_setup(const Plusargs& args, const std::string& cases, uint64_t seed, TestSetup& setup,
                std::string& error);

// Programs the setup, enables and waits for DATA_VALID
bool bring_up(TopBench& bench, ChainDriver& chain, const TestSetup& setup, uint64_t budget);

void test_chain(VerilatedContext* context, const TestSetup& setup, bool overflow);
void test_symbol_errors(VerilatedContext* context, const TestSetup& setup);
void test_symbol_errors_model(VerilatedContext* context, const TestSetup& setup);
void test_code_dropout(VerilatedContext* context, const TestSetup& setup);
void test_design_point(VerilatedContext* context, const TestSetup& setup);
void test_reset(VerilatedContext* context, const TestSetup& setup, bool soft);
void test_apb_basic(VerilatedContext* context, const TestSetup& setup);

}  // namespace apd
