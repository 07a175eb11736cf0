#include "verilated.h"

// Every $error and failed assertion counted by the Verilator runtime
extern "C" int tb_error_count() { return Verilated::threadContextp()->errorCount(); }
