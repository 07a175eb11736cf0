#!/bin/sh
# Builds and runs the scorer unit testbench at depths 4, 6 and 8 from the
# repository root. Each build prints its own "N passed, M failed" line and
# the last line sums them.
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
total_passed=0
total_failed=0
for build in "4 64 4" "16 256 6" "4 512 8" "8 128 5"; do
  set -- $build
  name="l$1_t$2_d$3"
  out="$root/build/score/lane/$name"
  mkdir -p "$out"
  verilator --binary --timing --assert -j 0 \
    --x-initial unique --x-assign unique \
    -Wno-fatal -Irtl/include --top-module tb_scorer \
    -GLANES=$1 -GTREES=$2 -GDEPTH=$3 \
    --Mdir "$out/obj" -o tb_scorer \
    -CFLAGS -O2 \
    rtl/hbd_scorer.v rtl/hbd_tree_lane.v rtl/hbd_lane_level.v rtl/hbd_lane_leaf.v \
    rtl/hbd_ram_sp.v rtl/hbd_ram_1r1w.v rtl/hbd_fifo.v rtl/hbd_secded_dec.v \
    dv/bind/hbd_fifo_checker.sv dv/bind/hbd_scorer_checker.sv \
    dv/bind/hbd_tree_lane_checker.sv \
    dv/unit/lane/tb_scorer.sv dv/unit/lane/lane_ref.c \
    > "$out/build.log" 2>&1 || { cat "$out/build.log"; echo "0 passed, 1 failed"; exit 1; }
  rc=0
  "$out/obj/tb_scorer" +verilator+seed+1 +verilator+rand+reset+2 \
    +verilator+error+limit+100 > "$out/run.log" 2>&1 || rc=$?
  cat "$out/run.log" | grep -v "passed, .* failed" || true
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
