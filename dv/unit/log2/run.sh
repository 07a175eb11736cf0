#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/arith/log2"
mkdir -p "$build"
cd "$root"
verilator --binary --timing --assert -j "${TB_JOBS:-0}" \
  --x-initial unique --x-assign unique \
  -Irtl/include --top-module tb_log2 \
  --Mdir "$build/obj" -o tb_log2 \
  -CFLAGS "-O2 -I$root/dv/unit/log2" -LDFLAGS -lquadmath \
  rtl/hbd_lzc.v rtl/hbd_norm.v rtl/hbd_log2_rom.v rtl/hbd_log2.v \
  dv/bind/hbd_log2_checker.sv dv/unit/log2/tb_log2.sv dv/unit/log2/log2_ref.c \
  > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
"$build/obj/tb_log2" +verilator+seed+1 +verilator+rand+reset+2 \
  +verilator+error+limit+1000 +verilator+quiet
