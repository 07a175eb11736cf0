#!/bin/sh
# Builds and runs the ensemble unit testbench at several lane and tree counts
# from the repository root. Each build prints its own "N passed, M failed"
# line and the last line sums them.
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
total_passed=0
total_failed=0
for build in "16 64" "16 256" "8 128" "4 512"; do
  set -- $build
  name="l$1_t$2"
  out="$root/build/score/ensemble/$name"
  mkdir -p "$out"
  verilator --binary --timing --assert -j 0 \
    --x-initial unique --x-assign unique \
    -Wno-fatal -Irtl/include --top-module tb_ensemble \
    -GLANES=$1 -GTREES=$2 \
    --Mdir "$out/obj" -o tb_ensemble \
    -CFLAGS -O2 \
    rtl/hbd_ensemble.v rtl/hbd_class_sum.v rtl/hbd_fifo.v rtl/hbd_ram_1r1w.v \
    dv/bind/hbd_fifo_checker.sv dv/bind/hbd_ensemble_checker.sv \
    dv/unit/ensemble/tb_ensemble.sv dv/unit/ensemble/ens_ref.c \
    > "$out/build.log" 2>&1 || { cat "$out/build.log"; echo "0 passed, 1 failed"; exit 1; }
  rc=0
  "$out/obj/tb_ensemble" +verilator+seed+1 +verilator+rand+reset+2 \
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
