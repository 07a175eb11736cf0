`verilator_config

// Coverage counts only the RTL and the bound checkers, so the top-level
// testbench is left uninstrumented.
coverage_off -file "*dv/tb/*"
