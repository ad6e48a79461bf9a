#pragma once

#include "case_file.h"
#include "options.h"

// Gaussian detection estimate of one search dwell for the signal of a case file
int run_estimate(const apd::Plusargs &args, const apd::CaseFile &cases);
