#!/bin/sh
# Builds and runs the trigger unit testbench from the repository root at the
# default and the large latency. The builds are compiled in parallel. Each
# prints its own "N passed, M failed" line and the last line sums them.
# "run.sh planted" runs the planted-fault check instead.
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
builds="16:256:6 4:512:8"

# build_one LANES:TREES:DEPTH OUT RTL
build_one() {
  lanes=${1%%:*}
  rest=${1#*:}
  trees=${rest%%:*}
  depth=${rest#*:}
  out=$2
  mkdir -p "$out"
  verilator --binary --timing --assert -j 2 \
    --x-initial unique --x-assign unique \
    -Wno-fatal -Irtl/include --top-module tb_trigger \
    -GLANES=$lanes -GTREES=$trees -GDEPTH=$depth \
    --Mdir "$out/obj" -o tb_trigger \
    -CFLAGS -O2 \
    "$3" dv/bind/hbd_trigger_checker.sv dv/unit/trigger/tb_trigger.sv \
    > "$out/build.log" 2>&1
  echo $? > "$out/build.rc"
}

# PLANTED FAULT
# A deliberate test bug on a copy of hbd_trigger.v takes a pixel decision
# whatever its frame number. Only the stale decisions carry another frame's
# number, so the checker rules that stay on in the stale-decision phase must
# fire there and nowhere else, and the rules switched off there must not.
if [ "${1:-}" = planted ]; then
  out="$root/build/score/trigger/planted"
  mkdir -p "$out"
  passed=0
  failed=0
  verdict() {
    if [ "$1" = ok ]; then passed=$((passed + 1)); else failed=$((failed + 1)); echo "FAIL  $2"; fi
  }
  sed 's/wire trg_own = (dec_frame == trg_frame_q);/wire trg_own = 1'"'"'b1;/' \
    rtl/hbd_trigger.v > "$out/hbd_trigger.v"
  if cmp -s rtl/hbd_trigger.v "$out/hbd_trigger.v"; then
    echo "the planted fault no longer applies to rtl/hbd_trigger.v"
    echo "0 passed, 1 failed"
    exit 1
  fi
  build_one 16:256:6 "$out" "$out/hbd_trigger.v"
  if [ "$(cat "$out/build.rc")" != 0 ]; then
    cat "$out/build.log"
    echo "0 passed, 1 failed"
    exit 1
  fi
  "$out/obj/tb_trigger" +verilator+seed+1 +verilator+rand+reset+2 \
    +verilator+error+limit+100000 > "$out/run.log" 2>&1
  verdict "$([ $? -ne 0 ] && echo ok)" "the testbench passed with the planted fault"
  set -- $(sed -n 's/^stale decisions from cycle \([0-9]*\) to \([0-9]*\)$/\1 \2/p' "$out/run.log")
  if [ $# -ne 2 ]; then
    echo "no stale phase line in $out/run.log"
    echo "$passed passed, $((failed + 1)) failed"
    exit 1
  fi
  # Edges are 10 time units apart and the first is at 5, so an assertion
  # reported at time t is checked at the edge the testbench numbers (t - 5) / 10 + 1.
  sed -n 's/^\[\([0-9]*\)\] .*Assertion failed in .*u_hbd_trigger_checker\.\([A-Za-z_0-9]*\): .*/\1 \2/p' \
    "$out/run.log" > "$out/fired.txt"
  awk -v from="$1" -v to="$2" '{ edge = ($1 - 5) / 10 + 1; where = (edge >= from && edge < to) ? "inside" : "outside"; print $2, where }' \
    "$out/fired.txt" | sort | uniq -c > "$out/fired_counts.txt"
  cat "$out/fired_counts.txt"
  verdict "$(grep -q -v -E ' (a_decision_timed|a_decision_in_time|a_decision_frame) ' "$out/fired_counts.txt" && echo ok)" \
    "no rule that stays on fired"
  verdict "$(grep -q ' outside$' "$out/fired_counts.txt" || echo ok)" "a rule fired outside the stale phase"
  verdict "$(grep -q -E ' (a_decision_timed|a_decision_in_time|a_decision_frame) ' "$out/fired_counts.txt" || echo ok)" \
    "a rule switched off in the stale phase fired"
  echo "$passed passed, $failed failed"
  [ "$failed" -eq 0 ]
  exit
fi

for build in $builds; do
  lanes=${build%%:*}
  rest=${build#*:}
  build_one "$build" "$root/build/score/trigger/l${lanes}_t${rest%%:*}_d${rest#*:}" rtl/hbd_trigger.v &
done
wait

total_passed=0
total_failed=0
for build in $builds; do
  lanes=${build%%:*}
  rest=${build#*:}
  name="l${lanes}_t${rest%%:*}_d${rest#*:}"
  out="$root/build/score/trigger/$name"
  if [ "$(cat "$out/build.rc")" != 0 ]; then
    cat "$out/build.log"
    echo "$name: build failed"
    total_failed=$((total_failed + 1))
    continue
  fi
  rc=0
  "$out/obj/tb_trigger" +verilator+seed+1 +verilator+rand+reset+2 \
    +verilator+error+limit+100 > "$out/run.log" 2>&1 || rc=$?
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$out/run.log" || true
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out/run.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$name: no result line (exit $rc)"
    total_failed=$((total_failed + 1))
    continue
  fi
  echo "$name: $line"
  total_passed=$((total_passed + ${line%% passed*}))
  failed=${line#*passed, }
  failed=${failed%% failed}
  total_failed=$((total_failed + failed))
  if [ "$rc" -ne 0 ] && [ "$failed" -eq 0 ]; then
    total_failed=$((total_failed + 1))
  fi
done
echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
