#include <cstdio>
#include <string>

#include "check.h"
#include "harness_selftest.h"
#include "options.h"
#include "top_tests.h"
#include "verilated.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  apd::Plusargs args(argc, argv);
  apd::Report& report = apd::Report::get();

  // SEED AND CASE FILES
  const std::string cases = args.text("cases", "dv/tests/cases");
  const std::string seed_name = args.text("seed", "");
  uint64_t seed = 0;
  if (seed_name.empty() || !apd::lookup_seed(cases + "/seeds.txt", seed_name, seed)) {
    report.fail("seed '%s' not found in %s/seeds.txt", seed_name.c_str(), cases.c_str());
    return report.finish();
  }
  apd::TestSetup setup;
  std::string error;
  if (!apd::load_setup(args, cases, seed, setup, error)) {
    report.fail("%s", error.c_str());
    return report.finish();
  }
  report.note("seed %s = %llu", seed_name.c_str(), static_cast<unsigned long long>(seed));

  // DISPATCH
  const std::string test = args.text("test", "");
  try {
    if (test == "harness") {
      apd::run_harness_selftest(setup.code, setup.signal, seed);
    } else if (test == "chain") {
      apd::test_chain(context.get(), setup, false);
    } else if (test == "chain_overflow") {
      apd::test_chain(context.get(), setup, true);
    } else if (test == "reset_hw") {
      apd::test_reset(context.get(), setup, false);
    } else if (test == "reset_soft") {
      apd::test_reset(context.get(), setup, true);
    } else if (test == "symbol_errors") {
      apd::test_symbol_errors(context.get(), setup);
    } else if (test == "symbol_errors_model") {
      apd::test_symbol_errors_model(context.get(), setup);
    } else if (test == "code_dropout") {
      apd::test_code_dropout(context.get(), setup);
    } else if (test == "design_point") {
      apd::test_design_point(context.get(), setup);
    } else if (test == "apb_basic") {
      apd::test_apb_basic(context.get(), setup);
    } else {
      report.fail("unknown test '%s'", test.c_str());
    }
  } catch (const std::exception& failure) {
    report.fail("%s", failure.what());
  }
  return report.finish();
}
