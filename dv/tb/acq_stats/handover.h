#pragma once

#include <vector>

#include "case_file.h"
#include "options.h"

// Errors of the handover model over the passing verifies of one signal setting: closed rate less
// the stimulus rate (chip/s) and code left after the final slew (chips)
struct HandoverFigures {
  std::vector<double> rate_errors, phase_errors;
  int passed = 0;
  double rate_mean = 0.0, rate_spread = 0.0, rate_bound = 0.0;     // bound: 99 % of |error|
  double phase_mean = 0.0, phase_spread = 0.0, phase_bound = 0.0;
};

bool handover_model(const apd::Plusargs &args, const apd::CaseFile &cases, HandoverFigures &figures);
void summarize_errors(const std::vector<double> &values, double &mean, double &spread, double &bound);

// Monte Carlo of the code-rate handover model over verify sequences of one signal setting
int run_handover(const apd::Plusargs &args, const apd::CaseFile &cases);

// The engine's closed rate and final slew against the stimulus and the model
int run_handover_rtl(const apd::Plusargs &args, const apd::CaseFile &cases, int argc, char **argv);
