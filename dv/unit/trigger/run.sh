#!/bin/sh
# Builds and runs the trigger unit testbench at the default and the large
# latency from the repository root. The last line sums the builds.
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
total_passed=0
total_failed=0
for build in "16 256 6" "4 512 8"; do
  set -- $build
  name="l$1_t$2_d$3"
  out="$root/build/score/trigger/$name"
  mkdir -p "$out"
  verilator --binary --timing --assert -j 0 \
    --x-initial unique --x-assign unique \
    -Wno-fatal -Irtl/include --top-module tb_trigger \
    -GLANES=$1 -GTREES=$2 -GDEPTH=$3 \
    --Mdir "$out/obj" -o tb_trigger \
    -CFLAGS -O2 \
    rtl/hbd_trigger.v dv/bind/hbd_trigger_checker.sv dv/unit/trigger/tb_trigger.sv \
    > "$out/build.log" 2>&1 || { cat "$out/build.log"; echo "0 passed, 1 failed"; exit 1; }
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
