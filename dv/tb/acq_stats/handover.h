#pragma once

#include "case_file.h"
#include "options.h"

// Monte Carlo of the code-rate handover model over verify sequences of one signal setting
int run_handover(const apd::Plusargs &args, const apd::CaseFile &cases);
