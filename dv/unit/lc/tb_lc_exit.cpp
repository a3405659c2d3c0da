// Process exit for the testbench, so a failed run returns a non-zero status after its summary.
#include <cstdio>
#include <cstdlib>

extern "C" void tb_lc_exit(int code) {
  std::fflush(stdout);
  std::exit(code);
}
