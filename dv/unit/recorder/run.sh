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
  -CFLAGS -O0 \
  rtl/hbd_ram_1r1w.v rtl/hbd_recorder.v dv/bind/hbd_recorder_checker.sv \
  dv/unit/recorder/tb_recorder.sv \
  > "$build/build.log" 2>&1 || { cat "$build/build.log"; exit 1; }
status=0
"$build/obj/tb_recorder" +verilator+seed+1 +verilator+rand+reset+2 \
  +verilator+error+limit+1000 +verilator+quiet > "$build/run.log" 2>&1 || status=1
grep -v -E '^[0-9]+ passed, [0-9]+ failed$|Verilog \$finish' "$build/run.log" || true
line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run.log" | tail -1)
if [ -z "$line" ]; then
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$line"
[ "$status" -eq 0 ] && [ "${line#*, }" = "0 failed" ]
