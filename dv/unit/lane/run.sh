#!/bin/sh
# Builds and runs the scorer unit testbench from the repository root at
# depths 4 to 8 and 4, 8 and 16 lanes, down to 4 slots a tile at depth 8. The
# builds are compiled in parallel.
# Each prints its own "N passed, M failed" line and the last line sums them.
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
builds="4:64:4 16:256:6 4:512:8 16:64:5 8:128:7 16:64:8"

build_one() {
  lanes=${1%%:*}
  rest=${1#*:}
  trees=${rest%%:*}
  depth=${rest#*:}
  out="$root/build/score/lane/l${lanes}_t${trees}_d${depth}"
  mkdir -p "$out"
  verilator --binary --timing --assert -j 2 \
    --x-initial unique --x-assign unique \
    -Wno-fatal -Irtl/include --top-module tb_scorer \
    -GLANES=$lanes -GTREES=$trees -GDEPTH=$depth \
    --Mdir "$out/obj" -o tb_scorer \
    -CFLAGS -O2 \
    rtl/hbd_scorer.v rtl/hbd_tree_lane.v rtl/hbd_lane_level.v rtl/hbd_lane_leaf.v \
    rtl/hbd_ram_sp.v rtl/hbd_ram_1r1w.v rtl/hbd_fifo.v rtl/hbd_secded_dec.v \
    dv/bind/hbd_fifo_checker.sv dv/bind/hbd_scorer_checker.sv \
    dv/bind/hbd_tree_lane_checker.sv \
    dv/unit/lane/tb_scorer.sv dv/unit/lane/lane_ref.c \
    > "$out/build.log" 2>&1
  echo $? > "$out/build.rc"
}

for build in $builds; do
  build_one "$build" &
done
wait

total_passed=0
total_failed=0
for build in $builds; do
  lanes=${build%%:*}
  rest=${build#*:}
  name="l${lanes}_t${rest%%:*}_d${rest#*:}"
  out="$root/build/score/lane/$name"
  if [ "$(cat "$out/build.rc")" != 0 ]; then
    cat "$out/build.log"
    echo "$name: build failed"
    total_failed=$((total_failed + 1))
    continue
  fi
  rc=0
  "$out/obj/tb_scorer" +verilator+seed+1 +verilator+rand+reset+2 \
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
