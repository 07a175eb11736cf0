#include "verilated.h"
#include "verilated_cov.h"

// Some unit testbenches end by calling exit() from their C code, which skips
// the coverage write at the end of the generated main. The link wraps exit()
// so that the data is written first.
extern "C" [[noreturn]] void __real_exit(int status);

extern "C" [[noreturn]] void __wrap_exit(int status) {
  Verilated::threadContextp()->coveragep()->write();
  __real_exit(status);
}
