#include <memory>
#include <string>

#include "check.h"
#include "link_common.h"
#include "options.h"
#include "verilated.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  apd::Plusargs args(argc, argv);
  apd::Report& report = apd::Report::get();
  apd::set_link_args(&args);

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
  if (!apd::load_link_setup(args, cases, seed, setup, error)) {
    report.fail("%s", error.c_str());
    return report.finish();
  }
  report.note("seed %s = %llu", seed_name.c_str(), static_cast<unsigned long long>(seed));

  // DISPATCH
  const std::string test = args.text("test", "");
  try {
    if (test == "unmodulated") {
      apd::test_unmodulated(context.get(), setup);
    } else if (test == "plain_tone") {
      apd::test_plain_tone(context.get(), setup);
    } else if (test == "dropout") {
      apd::test_dropout(context.get(), setup);
    } else if (test == "phase_steps") {
      apd::test_phase_steps(context.get(), setup);
    } else if (test == "unaligned_data") {
      apd::test_unaligned_data(context.get(), setup);
    } else if (test == "interrupts") {
      apd::test_interrupts(context.get(), setup);
    } else if (test == "apply_states") {
      apd::test_apply_states(context.get(), setup);
    } else if (test == "reacquisition") {
      apd::test_reacquisition(context.get(), setup);
    } else if (test == "telemetry") {
      apd::test_telemetry(context.get(), setup);
    } else if (test == "telemetry_level") {
      apd::test_telemetry_level(context.get(), setup);
    } else if (test == "irq_races") {
      apd::test_irq_races(context.get(), setup);
    } else if (test == "adc_in_reset") {
      apd::test_adc_in_reset(context.get(), setup);
    } else if (test == "retune") {
      apd::test_retune(context.get(), setup);
    } else if (test == "reset_hw_ports") {
      apd::test_port_resets(context.get(), setup, false);
    } else if (test == "reset_soft_ports") {
      apd::test_port_resets(context.get(), setup, true);
    } else if (test == "fade_reacq") {
      apd::test_fade_reacq(context.get(), setup);
    } else if (test == "antenna_switch") {
      apd::test_antenna_switch(context.get(), setup);
    } else if (test == "relay_switch") {
      apd::test_relay_switch(context.get(), setup);
    } else if (test == "dropout_apply") {
      apd::test_dropout_apply(context.get(), setup);
    } else if (test == "aid_ratio_apply") {
      apd::test_aid_ratio_apply(context.get(), setup);
    } else {
      report.fail("unknown test '%s'", test.c_str());
    }
  } catch (const std::exception& failure) {
    report.fail("%s", failure.what());
  }
  return report.finish();
}
