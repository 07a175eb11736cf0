#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/arith/div"
mkdir -p "$build"
cd "$root"
verilator --binary --timing --assert -j "${TB_JOBS:-0}" \
  --x-initial unique --x-assign unique \
  -Irtl/include --top-module tb_div \
  --Mdir "$build/obj" -o tb_div \
  -CFLAGS -O2 \
  rtl/hbd_norm.v rtl/hbd_div.v dv/bind/hbd_div_checker.sv \
  dv/unit/div/tb_div.sv dv/unit/div/div_ref.c \
  > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
"$build/obj/tb_div" +verilator+seed+1 +verilator+rand+reset+2 \
  +verilator+error+limit+1000 +verilator+quiet
