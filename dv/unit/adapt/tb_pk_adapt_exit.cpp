// Process exit, so the summary stays the last line and a failed run returns a non-zero status.
#include <cstdio>
#include <cstdlib>

extern "C" void tb_adapt_exit(int code) {
  std::fflush(stdout);
  std::exit(code);
}
