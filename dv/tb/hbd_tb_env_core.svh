// RUN STATE
localparam int FAIL_PRINT_MAX = 100;
localparam int RESET_CYCLES = 8;
localparam int RESET_IGNORE = 4;  // edges the drivers stay idle after the last reset edge

bit sv_mode;  // the env has started and drives the ports
chandle ref_model;
longint unsigned edge_n;
longint unsigned budget_edge = 10000000;
string test_name;
string cases_dir;
string out_path;
int passes;
int fails;
int fail_prints;
bit finished;
bit verbose;
event edge_event;  // every sample of the edge is taken, test threads may run
event memory_event;  // the drivers are done, the write slave may act
longint unsigned rng_state;

function automatic chandle model();
  return ref_model;
endfunction

// Value of +name=value, "1" for a bare +name
function automatic string plusarg(string name);
  string value;
  if ($value$plusargs({name, "=%s"}, value)) return value;
  if ($test$plusargs(name)) return "1";
  return "";
endfunction

// CHECKS AND REPORTS
function automatic void report(string tag, string msg);
  $display("[%0d] %s%s", edge_n, tag, msg);
  $fflush();
endfunction

function automatic void check_pass();
  passes++;
endfunction

function automatic void check_fail(string msg);
  fails++;
  if (fail_prints++ < FAIL_PRINT_MAX) report("FAIL ", msg);
endfunction

function automatic void check(bit ok, string msg);
  if (ok) check_pass();
  else check_fail(msg);
endfunction

function automatic void info(string msg);
  report("", msg);
endfunction

function automatic int failures();
  return fails;
endfunction

// TIME
function automatic longint unsigned now();
  return edge_n;
endfunction

// Like every blocking call, waits at least one edge.
task automatic wait_cycles(longint unsigned cycles);
  longint unsigned until_edge = edge_n + cycles;
  do @(edge_event); while (edge_n < until_edge);
endtask

task automatic wait_scrub_settled();
  longint unsigned settled = hbd_ref_scrub_settled(ref_model);
  if (settled > edge_n) wait_cycles(settled - edge_n);
endtask

function automatic void set_budget(longint unsigned cycles);
  budget_edge = edge_n + cycles;
endfunction

function automatic string out_dir();
  return out_path;
endfunction

// RANDOM NUMBERS (SplitMix64)
function automatic longint unsigned rand_u64();
  longint unsigned z;
  rng_state += 64'h9E37_79B9_7F4A_7C15;
  z = rng_state;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

// Inclusive
function automatic int rand_range(int lo, int hi);
  if (hi <= lo) return lo;
  return lo + int'(rand_u64() % u64_t'(longint'(hi) - longint'(lo) + 1));
endfunction

function automatic real rand_unit();
  return real'(rand_u64() >> 11) * (1.0 / 9007199254740992.0);
endfunction
