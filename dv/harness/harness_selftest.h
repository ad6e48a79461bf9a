#pragma once

#include <cstdint>
#include <string>

#include "pn_code.h"
#include "if_generator.h"

namespace apd {

// Checks the stimulus against its own definitions: the code pair, the
// carrier to noise density, the VGA law and the Bi-phase-L convention.
// Results go to Report.
void run_harness_selftest(const CodeSpec& code, const SignalConfig& base, uint64_t seed);

}  // namespace apd
