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
event edge_event;  // the ordered threads of the edge are done, direct waiters may run
event ports_event;  // the env changed port values between edges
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

// WAITING THREADS
// A waiting thread parks on a sleeper of its own, and the edge process
// releases the sleepers that are due one at a time, in list order.
class hbd_wait_condition;
  virtual function bit met();
    return 1'b1;
  endfunction
endclass

class hbd_sleeper;
  longint unsigned from;  // first edge that may release it
  longint unsigned due;  // released at this edge at the latest, 0 for no limit
  hbd_wait_condition condition;  // released between the two once it is met
  bit parked;  // blocked on wake
  bit released;
  event wake;
endclass

hbd_sleeper sleepers[$];
int turn_at = -1;  // list place of the thread being released, -1 between releases
longint unsigned edge_time;  // time of the last edge
longint unsigned edge_period;  // time between the last two edges, 0 before the second

// A thread that waits in its own release turn, and every thread it forks,
// takes the list place it was released from, so threads keep the order in
// which they first waited.
//
// A thread blocked on a class event is resumed at every evaluation pass of
// the simulator to test the event, several times a cycle. The thread
// therefore sleeps on a delay up to the edge that may release it and blocks
// on its event only from there. Waking from the delay comes before the
// clocking event of that edge, which follows the NBA region. A thread waiting
// on a condition that is not met is sent back onto the delay for the next
// edge.
task automatic sleep(hbd_sleeper s);
  if (turn_at >= 0) begin
    sleepers.insert(turn_at, s);
    turn_at++;
  end else begin
    sleepers.push_back(s);
  end
  while (!s.released) begin
    longint unsigned next = s.from > edge_n ? s.from : edge_n + 1;
    if (edge_period != 0) begin
      longint unsigned wake_at = edge_time + (next - edge_n) * edge_period;
      if (wake_at > $time) #(wake_at - $time);
    end
    s.parked = 1'b1;
    @(s.wake);
  end
endtask

function automatic bit sleeper_due(hbd_sleeper s);
  if (edge_n < s.from) return 1'b0;
  if (s.due != 0 && edge_n >= s.due) return 1'b1;
  return s.condition != null && s.condition.met();
endfunction

// The #0 returns once the released thread and whatever it forked have
// blocked again, because the inactive region runs only after the active one
// has emptied. Test code therefore must not use #0 itself.
task automatic release_sleepers();
  int i = 0;
  while (i < sleepers.size()) begin
    hbd_sleeper s = sleepers[i];
    if (!sleeper_due(s)) begin
      if (s.parked && s.condition != null && edge_period != 0) begin
        s.parked = 1'b0;
        ->s.wake;
      end
      i++;
      continue;
    end
    if (!s.parked) check_fail("a waiting thread was not parked at its release edge");
    sleepers.delete(i);
    turn_at = i;
    s.parked = 1'b0;
    s.released = 1'b1;
    ->s.wake;
    #0;
    i = turn_at;
    turn_at = -1;
  end
endtask

// TIME
function automatic longint unsigned now();
  return edge_n;
endfunction

// Like every blocking call, waits at least one edge.
task automatic wait_cycles(longint unsigned cycles);
  hbd_sleeper s = new;
  s.from = edge_n + (cycles > 0 ? cycles : 1);
  s.due = s.from;
  sleep(s);
endtask

// Until the condition is met, at least one edge and at most timeout edges.
// A wait that was needed counts one check, failed at the timeout.
task automatic wait_condition(hbd_wait_condition c, longint unsigned timeout, string what);
  hbd_sleeper s;
  if (c.met()) return;
  s = new;
  s.from = edge_n + 1;
  s.due = edge_n + (timeout > 0 ? timeout : 1);
  s.condition = c;
  sleep(s);
  `CHECK(c.met(), ("timed out after %0d cycles waiting for %s", timeout, what))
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
