// Coverage database of a failing run, written before $fatal ends the process.
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

extern "C" void pk_tb_write_coverage() {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
}
