#!/bin/sh
# Builds and runs the hbd_features unit testbench from the repository root.
# An optional argument picks the build: default (the default), small or large.
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build_name=${1:-default}
case "$build_name" in
  default) params="-GPIXEL_W=16 -GTILE_MAX=512 -GLANES=16 -GTREES=256 -GDEPTH=6" ;;
  small) params="-GPIXEL_W=12 -GTILE_MAX=64 -GLANES=4 -GTREES=64 -GDEPTH=4" ;;
  large) params="-GPIXEL_W=16 -GTILE_MAX=1024 -GLANES=4 -GTREES=512 -GDEPTH=8" ;;
  *) echo "unknown build $build_name"; exit 1 ;;
esac
build="$root/build/features/$build_name"
mkdir -p "$build"
cd "$root"
verilator --binary --timing --assert -j "${TB_JOBS:-0}" \
  --x-initial unique --x-assign unique \
  -Irtl/include -Idv/model --top-module tb_features $params \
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
  > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
"$build/obj/tb_features" +verilator+seed+1 +verilator+rand+reset+2 \
  +verilator+error+limit+1000 +verilator+quiet
