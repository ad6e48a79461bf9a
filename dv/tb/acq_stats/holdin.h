#pragma once

#include "case_file.h"
#include "options.h"

namespace apd {

// Hold-in energy over the noise floor, with the engine or with its double-precision model alone
int run_holdin(const Plusargs &args, const CaseFile &cases, int argc, char **argv);

}  // namespace apd
