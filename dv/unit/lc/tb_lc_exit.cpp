// Process exit for the testbench, so a failed run returns a non-zero status after its summary.
#include <cstdio>
#include <cstdlib>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

extern "C" void tb_lc_exit(int code) {
  std::fflush(stdout);
#if VM_COVERAGE
  // The generated main writes the coverage database only when the model finishes.
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::exit(code);
}
