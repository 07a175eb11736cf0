#!/bin/sh
# Builds and runs the ingress and moments unit testbench from the repository root,
# at the default build, at TILE_MAX 1024 and at the small build. The default
# scenarios also run at TILE_MAX 1024. SEED picks the stimulus, 1 unless set.
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

BUILDS="default large small"
RUNS="default:default large:large large:default small:small"
SEED=${SEED:-1}

params() {
  case $1 in
    default) echo "-GPIXEL_W=16 -GTILE_MAX=512" ;;
    large) echo "-GPIXEL_W=16 -GTILE_MAX=1024" ;;
    small) echo "-GPIXEL_W=12 -GTILE_MAX=64" ;;
  esac
}

build_one() {
  build="$root/build/pixel/$1"
  mkdir -p "$build"
  rm -f "$build/obj/tb_moments"
  # shellcheck disable=SC2046
  verilator --binary --timing --assert -j "${TB_JOBS:-0}" \
    --x-initial unique --x-assign unique \
    -Irtl/include --top-module tb_moments $(params "$1") \
    --Mdir "$build/obj" -o tb_moments \
    -CFLAGS -O2 \
    rtl/hbd_ingress.v rtl/hbd_moments.v rtl/hbd_moments_beat.v rtl/hbd_moments_seg.v \
    rtl/hbd_moments_mul.v rtl/hbd_moments_acc.v \
    dv/bind/hbd_ingress_checker.sv dv/bind/hbd_moments_checker.sv \
    dv/unit/moments/tb_moments.sv dv/unit/moments/moments_ref.c \
    > "$build/build.log" 2>&1
}

# BUILDS
# One at a time, so that TB_JOBS bounds the compile jobs.
for name in $BUILDS; do
  build_one "$name" || true
done

total_passed=0
total_failed=0
for run in $RUNS; do
  name=${run%%:*}
  suite=${run#*:}
  build="$root/build/pixel/$name"
  if [ ! -x "$build/obj/tb_moments" ]; then
    cat "$build/build.log"
    echo "$name: build failed"
    total_failed=$((total_failed + 1))
    continue
  fi
  if [ "$suite" != "$name" ]; then
    name="$name $suite"
  fi
  log="$build/run_$suite.log"
  "$build/obj/tb_moments" +suite=$suite +seed="$SEED" +verilator+seed+1 +verilator+rand+reset+2 \
    +verilator+error+limit+1000 +verilator+quiet > "$log" 2>&1 || true
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | sed "s/^/$name: /"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$name: no result line"
    total_failed=$((total_failed + 1))
    continue
  fi
  echo "$name: $line"
  p=$(echo "$line" | sed 's/ passed.*//')
  f=$(echo "$line" | sed 's/.*passed, \([0-9]*\) failed/\1/')
  total_passed=$((total_passed + p))
  total_failed=$((total_failed + f))
  # an assertion failure is counted even when every model check passed
  if grep -q -E '%Error|%Fatal|Assertion failed' "$log"; then
    total_failed=$((total_failed + 1))
  fi
done

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" = 0 ]
