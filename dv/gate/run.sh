#!/bin/bash
# Usage: dv/gate/run.sh [TEST]   (a top-level test of the small build, main by default)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

test=${1:-main}
out=${GATE_WORK:-$root/build/gates}
nick=gates_small
netlist=$out/results/asap7/$nick/base/1_2_yosys.v
params=$(grep -E '^-G' rtl/build_small.f | sed -e 's/^-G//' -e 's/=/ /' | tr '\n' ' ')
passed=0
failed=0
mkdir -p "$out"

fail() {
  echo "$1"
  failed=$((failed + 1))
}

if [ -z "${FLOW_HOME:-}" ]; then
  echo "FLOW_HOME must point at the OpenROAD flow scripts"
  echo "0 passed, 1 failed"
  exit 1
fi
stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
liberty=$FLOW_HOME/platforms/asap7/lib/NLDM

# SYNTHESIS
# The flow's own synthesis, with the macros and defines of syn/config.mk.
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  DESIGN_NAME=hbd_top DESIGN_NICKNAME=$nick WORK_HOME="$out" NUM_CORES="${NUM_CORES:-$(nproc)}" \
  VERILOG_FILES="$(ls "$root"/rtl/hbd_*.v | tr '\n' ' ')" VERILOG_TOP_PARAMS="$params" \
  synth > "$out/synth.log" 2>&1
if [ $? -ne 0 ] || [ ! -f "$netlist" ]; then
  echo "synthesis failed, see $out/synth.log"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "netlist $netlist, $(grep -c '_ASAP7_75t_R ' "$netlist") standard cells"

# RESET FROM X IN ICARUS
# Two checks: the control outputs after release, and prdata in register reads.
iverilog -g2005 -o "$out/tb_reset.vvp" -s tb_reset \
  dv/gate/tb_reset.v "$netlist" "$stdcell"/*RVT*.v "$stdcell"/empty.v syn/models/*.v \
  > "$out/reset_build.log" 2>&1
if [ $? -ne 0 ]; then
  fail "reset: Icarus build failed, see $out/reset_build.log"
else
  vvp -n "$out/tb_reset.vvp" > "$out/reset.log" 2>&1
  grep '^reset: ' "$out/reset.log"
  if grep -qx 'reset: 2 passed, 0 failed' "$out/reset.log"; then
    passed=$((passed + 1))
  else
    fail "reset: failed, see $out/reset.log"
  fi
fi

# FLAT NETLIST FOR VERILATOR
# Yosys gives every standard cell its Liberty function and flattens the
# netlist into its own primitives. The macros stay instances (blackboxes
# here) and Verilator takes their models from syn/models, as in the RTL run:
# a model flattened without proc loses its memory writes in write_verilog.
# No process may remain in the flat netlist.
libs=$(ls "$liberty"/asap7sc7p5t_*_RVT_TT_nldm_*.lib* | grep -v FAKE)
yosys -q -l "$out/flatten.log" -p "
  $(for lib in $libs; do echo "read_liberty -ignore_miss_func $lib;"; done)
  read_verilog -lib syn/models/*.v;
  read_verilog $netlist;
  hierarchy -top hbd_top;
  flatten;
  select -assert-none p:*;
  rename hbd_top hbd_top_netlist;
  write_verilog -noattr $out/hbd_top_flat.v" > /dev/null 2>&1
if [ $? -ne 0 ]; then
  fail "$test: flattening failed, see $out/flatten.log"
  echo "$passed passed, $failed failed"
  exit 1
fi

# TOP-LEVEL TEST ON THE NETLIST
# The bound checkers in dv/bind name RTL signals that the flat netlist no
# longer has, so they are left out of this build.
cases=$(ls dv/tests/cases/top_small_*.json)
python3 dv/tb/tb_cases.py "$out/cases" $cases > "$out/cases.log" 2>&1 || {
  fail "$test: case generation failed, see $out/cases.log"
  echo "$passed passed, $failed failed"
  exit 1
}
# The flat netlist verilates to about 120 files of C++. Each is compiled on its
# own and at low optimization, because the default grouping into one compile
# unit per build job makes units of tens of megabytes that build too slowly.
obj=$out/obj
verilator --binary --timing --assert -j "${GATE_JOBS:-4}" --output-groups 1000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ps/1ps \
  --x-initial unique --x-assign unique \
  --top-module tb_top --Mdir "$obj" -o Vtb_top \
  $(grep -E '^-G' rtl/build_small.f) \
  dv/gate/hbd_top.v "$out/hbd_top_flat.v" syn/models/*.v \
  -f dv/tb/tb.f \
  -CFLAGS "-O1 -std=c++20 -I$root/dv/model -I$root/sw -I$root/dv/tb" \
  -LDFLAGS -lquadmath \
  > "$out/build.log" 2>&1
if [ $? -ne 0 ]; then
  fail "$test: testbench build failed, see $out/build.log"
  echo "$passed passed, $failed failed"
  exit 1
fi

dir=$out/$test
rm -rf "$dir"
mkdir -p "$dir"
seed=$(( $(printf '%s' "small/$test" | cksum | cut -d' ' -f1) % 100000 + 1 ))
"$obj/Vtb_top" +test="$test" +cases="$out/cases" +out="$dir" +seed=$seed \
  +verilator+seed+$seed +verilator+rand+reset+2 +verilator+error+limit+1000 \
  > "$dir/sim.log" 2>&1
rc=$?
line=$(grep -E "^$test: [0-9]+ passed, [0-9]+ failed$" "$dir/sim.log" | tail -n 1)
grep -E 'FIGURE|FAIL' "$dir/sim.log" | head -40 | sed "s/^/$test: /"
verdict=PASS
if [ -z "$line" ] || [ $rc -ne 0 ] || grep -q '%Error' "$dir/sim.log" || ! echo "$line" | grep -q ' 0 failed$'; then
  verdict=FAIL
fi
if [ -f "$dir/onnx_jobs.txt" ]; then
  python3 dv/tb/tb_onnx.py "$dir" > "$dir/onnx.log" 2>&1 || verdict=FAIL
  grep -E '^onnx: [0-9]+ passed, 0 failed$' "$dir/onnx.log" || verdict=FAIL
fi
echo "$test: ${line#*: }, exit $rc on the netlist: $verdict"
if [ $verdict = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
