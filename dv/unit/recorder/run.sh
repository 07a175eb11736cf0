#!/bin/sh
# Builds and runs the hbd_recorder unit testbench from the repository root.
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/regs/recorder"
mkdir -p "$build"
cd "$root"
verilator --binary --timing --assert -j 0 \
  --x-initial unique --x-assign unique \
  -Irtl/include --top-module tb_recorder \
  --Mdir "$build/obj" -o tb_recorder \
  -CFLAGS -O2 \
  rtl/hbd_ram_1r1w.v rtl/hbd_recorder.v dv/bind/hbd_recorder_checker.sv \
  dv/unit/recorder/tb_recorder.sv \
  > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
"$build/obj/tb_recorder" +verilator+seed+1 +verilator+rand+reset+2 \
  +verilator+error+limit+1000 +verilator+quiet
