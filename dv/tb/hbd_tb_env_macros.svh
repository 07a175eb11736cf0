`ifndef HBD_TB_ENV_MACROS_SVH
`define HBD_TB_ENV_MACROS_SVH

// Counts a pass, or formats the message and counts a failure
`define CHECK(ok, args) \
  begin \
    if (ok) check_pass(); \
    else check_fail($sformatf args); \
  end

// Polls cond once per edge in the thread's release turn: no edge and no
// check when cond already holds, else a counted check at the end.
`define WAIT_FOR(ok, cond, timeout, what) \
  begin \
    longint unsigned wait_until__; \
    wait_until__ = now() + 64'(timeout); \
    ok = (cond); \
    if (!ok) begin \
      do wait_cycles(1); \
      while (!(cond) && now() < wait_until__); \
      ok = (cond); \
      `CHECK(ok, ("timed out after %0d cycles waiting for %s", 64'(timeout), what)) \
    end \
  end

`endif
