#!/bin/sh
# Builds and runs the ingress and moments unit testbench from the repository root,
# at the default build, at TILE_MAX 1024 and at the small build.
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

total_passed=0
total_failed=0

run_build() {
  name=$1
  shift
  build="$root/build/pixel/$name"
  mkdir -p "$build"
  if ! verilator --binary --timing --assert -j 0 \
    --x-initial unique --x-assign unique \
    -Irtl/include --top-module tb_moments "$@" \
    --Mdir "$build/obj" -o tb_moments \
    -CFLAGS -O2 \
    rtl/hbd_ingress.v rtl/hbd_moments.v rtl/hbd_moments_beat.v rtl/hbd_moments_seg.v \
    rtl/hbd_moments_mul.v rtl/hbd_moments_acc.v \
    dv/bind/hbd_ingress_checker.sv dv/bind/hbd_moments_checker.sv \
    dv/unit/moments/tb_moments.sv dv/unit/moments/moments_ref.c \
    > "$build/build.log" 2>&1; then
    cat "$build/build.log"
    echo "$name: build failed"
    total_failed=$((total_failed + 1))
    return
  fi
  "$build/obj/tb_moments" +suite=$name +verilator+seed+1 +verilator+rand+reset+2 \
    +verilator+error+limit+1000 +verilator+quiet > "$build/run.log" 2>&1 || true
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" | sed "s/^/$name: /"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$name: no result line"
    total_failed=$((total_failed + 1))
    return
  fi
  echo "$name: $line"
  p=$(echo "$line" | sed 's/ passed.*//')
  f=$(echo "$line" | sed 's/.*passed, \([0-9]*\) failed/\1/')
  total_passed=$((total_passed + p))
  total_failed=$((total_failed + f))
  if [ "$f" = 0 ] && grep -q -E '%Error|%Fatal|Assertion failed' "$build/run.log"; then
    total_failed=$((total_failed + 1))
  fi
}

run_build default -GPIXEL_W=16 -GTILE_MAX=512
run_build large -GPIXEL_W=16 -GTILE_MAX=1024
run_build small -GPIXEL_W=12 -GTILE_MAX=64

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" = 0 ]
