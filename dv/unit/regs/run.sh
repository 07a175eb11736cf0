#!/bin/sh
# Builds and runs the hbd_regs unit testbench from the repository root, at
# the default build and at the large build (where L >= 1024, so a 64 x 64
# frame breaks the frame-length rule). The register offsets come from
# sw/hbd_regs.h, turned into an SV package here.
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/regs/regs"
mkdir -p "$build"
cd "$root"
{
  echo "package hbd_regs_h;"
  sed -n -E \
    -e "s/^#define (HBD_[A-Z0-9_]+)[[:space:]]+0x([0-9A-Fa-f]+)u?[[:space:]]*$/  localparam int unsigned \1 = 32'h\2;/p" \
    -e "s/^#define (HBD_[A-Z0-9_]+)[[:space:]]+([0-9]+)u?[[:space:]]*$/  localparam int unsigned \1 = \2;/p" \
    sw/hbd_regs.h
  echo "endpackage"
} > "$build/hbd_regs_h.sv"
grep -q HBD_REG_CNT_DECIDED "$build/hbd_regs_h.sv"
total_pass=0
total_fail=0
status=0
for variant in default large; do
  case $variant in
    default) params="" ;;
    large) params="-GLANES=4 -GTREES=512 -GDEPTH=8 -GTILE_MAX=1024" ;;
  esac
  verilator --binary --timing --assert -j 2 \
    --x-initial unique --x-assign unique \
    -Irtl/include --top-module tb_regs $params \
    --Mdir "$build/obj_$variant" -o tb_regs \
    -CFLAGS -O0 \
    "$build/hbd_regs_h.sv" rtl/hbd_regs_check.v rtl/hbd_regs_counters.v rtl/hbd_regs_apb.v \
    rtl/hbd_regs_frame.v rtl/hbd_regs_control.v rtl/hbd_regs.v \
    dv/bind/hbd_regs_checker.sv dv/unit/regs/tb_regs.sv \
    > "$build/build_$variant.log" 2>&1 || { cat "$build/build_$variant.log"; exit 1; }
  "$build/obj_$variant/tb_regs" +verilator+seed+1 +verilator+rand+reset+2 \
    +verilator+error+limit+1000 +verilator+quiet > "$build/run_$variant.log" 2>&1 || status=1
  grep -v -E '^[0-9]+ passed, [0-9]+ failed$|Verilog \$finish' "$build/run_$variant.log" || true
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/run_$variant.log" | tail -1)
  if [ -z "$line" ]; then
    echo "$variant build: no result line"
    line="0 passed, 1 failed"
    status=1
  fi
  total_pass=$((total_pass + ${line%% passed*}))
  fails=${line#*, }
  total_fail=$((total_fail + ${fails%% failed}))
done
echo "$total_pass passed, $total_fail failed"
[ "$status" -eq 0 ] && [ "$total_fail" -eq 0 ]
