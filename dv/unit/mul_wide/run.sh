#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/arith/mul_wide"
mkdir -p "$build"
cd "$root"
verilator --binary --timing --assert -j "${TB_JOBS:-0}" \
  --x-initial unique --x-assign unique \
  -Irtl/include --top-module tb_mul_wide \
  --Mdir "$build/obj" -o tb_mul_wide \
  -CFLAGS -O2 \
  rtl/hbd_mul_wide.v dv/unit/mul_wide/tb_mul_wide.sv dv/unit/mul_wide/mul_ref.c \
  > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
"$build/obj/tb_mul_wide" +verilator+seed+1 +verilator+rand+reset+2 \
  +verilator+error+limit+1000 +verilator+quiet
