// Failed assertions and $error calls counted by the Verilator runtime.
#include "verilated.h"

extern "C" int tb_error_count() { return Verilated::threadContextp()->errorCount(); }
