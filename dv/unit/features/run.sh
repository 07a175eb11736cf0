#!/bin/sh
# Builds and runs the hbd_features unit testbench from the repository root.
# An argument picks one build (default, small or large), and without one the
# three builds run in turn. SEED picks the stimulus, 1 unless set.
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

BUILDS=${1:-default small large}
SEED=${SEED:-1}

params() {
  case $1 in
    default) echo "-GPIXEL_W=16 -GTILE_MAX=512 -GLANES=16 -GTREES=256 -GDEPTH=6" ;;
    small) echo "-GPIXEL_W=12 -GTILE_MAX=64 -GLANES=4 -GTREES=64 -GDEPTH=4" ;;
    large) echo "-GPIXEL_W=16 -GTILE_MAX=1024 -GLANES=4 -GTREES=512 -GDEPTH=8" ;;
  esac
}

total_passed=0
total_failed=0
for name in $BUILDS; do
  if [ -z "$(params "$name")" ]; then
    echo "unknown build $name"
    total_failed=$((total_failed + 1))
    continue
  fi

  # BUILD
  build="$root/build/features/$name"
  mkdir -p "$build"
  rm -f "$build/obj/tb_features"
  # shellcheck disable=SC2046
  verilator --binary --timing --assert -j "${TB_JOBS:-0}" \
    --x-initial unique --x-assign unique \
    -Irtl/include -Idv/model --top-module tb_features $(params "$name") \
    --Mdir "$build/obj" -o tb_features \
    -CFLAGS "-O2 -I$root/dv/model -I$root/dv/unit/log2" -LDFLAGS -lquadmath -LDFLAGS -lm \
    rtl/hbd_ram_sp.v rtl/hbd_fifo.v rtl/hbd_lzc.v rtl/hbd_norm.v \
    rtl/hbd_mul_wide.v rtl/hbd_div.v rtl/hbd_log2_rom.v rtl/hbd_log2.v \
    rtl/hbd_features_adder.v rtl/hbd_features_shape.v rtl/hbd_features_flux.v \
    rtl/hbd_history.v rtl/hbd_features.v \
    dv/bind/hbd_fifo_checker.sv dv/bind/hbd_div_checker.sv dv/bind/hbd_log2_checker.sv \
    dv/bind/hbd_history_checker.sv dv/bind/hbd_features_checker.sv \
    dv/unit/features/tb_features.sv dv/unit/features/features_tb.c \
    dv/model/hbd_ref_features.c dv/model/hbd_ref_moments.c \
    > "$build/build.log" 2>&1
  if [ ! -x "$build/obj/tb_features" ]; then
    cat "$build/build.log"
    echo "$name: build failed"
    total_failed=$((total_failed + 1))
    continue
  fi

  # RUN
  "$build/obj/tb_features" +seed="$SEED" +verilator+seed+1 +verilator+rand+reset+2 \
    +verilator+error+limit+1000 +verilator+quiet > "$build/run.log" 2>&1
  rc=$?
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" | sed "s/^/$name: /"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" | tail -n 1)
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
  if [ "$rc" != 0 ] && [ "$f" = 0 ]; then
    echo "$name: exit status $rc"
    total_failed=$((total_failed + 1))
  fi
done

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" = 0 ]
