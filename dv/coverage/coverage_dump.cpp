#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// The benches own their main() and never write coverage, so the coverage build wraps the
// destructor of the symbol-table base class at link time (-Wl,--wrap). It runs while the
// counters of the model are still in memory. The points are cleared afterwards, because a bench
// that builds a second model would otherwise leave the first one's points dangling.
extern "C" void __real__ZN13VerilatedSymsD2Ev(VerilatedSyms* syms);

extern "C" void __wrap__ZN13VerilatedSymsD2Ev(VerilatedSyms* syms) {
  static int model_index = 0;
  VerilatedContext* context = syms->_vm_contextp__;
  context->coveragep()->write(context->coverageFilename() + "." + std::to_string(model_index++));
  context->coveragep()->clear();
  __real__ZN13VerilatedSymsD2Ev(syms);
}
