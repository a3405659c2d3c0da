// Coverage database of a run that ends before the generated main can write it.
#include <csignal>
#include <unistd.h>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Called before $fatal or a DPI exit
extern "C" void pk_tb_write_coverage() {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
}

#if VM_COVERAGE
namespace {

// A run stopped by the time-out of its make rule still leaves its database, so the coverage of a
// slow known failure is not lost. The write is not async-signal-safe, which is accepted on this
// path because the process ends right after it.
void write_on_term(int) {
  pk_tb_write_coverage();
  _exit(128 + SIGTERM);
}

const bool term_handler = (std::signal(SIGTERM, write_on_term), true);

}  // namespace
#endif
