#!/bin/bash
# Usage: dv/accuracy/run.sh [CASE.json ...]   (default: every case in dv/tests/cases/accuracy)
# Exits 2 when a case, the build, a simulation or a figure cannot be had, and
# 1 when a record check fails or a target is missed.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=build/accuracy
jobs_max=${ACC_JOBS:-4}
fail() {
  echo "accuracy run cannot complete: $1"
  exit 2
}

python3 -c "import numpy, onnx, onnxruntime" || fail "numpy, onnx or onnxruntime missing"
cases=${*:-$(ls dv/tests/cases/accuracy/*.json 2>/dev/null)}
[ -n "$cases" ] || fail "no cases"
full=0
[ $# -eq 0 ] && full=1

# Longest simulations first, so the side-by-side runs end together
cases=$(python3 -c '
import json, sys
c = [(json.load(open(p)), p) for p in sys.argv[1:]]
c.sort(key=lambda x: -x[0]["width"] * x[0]["height"] * x[0]["frames"])
print(" ".join(p for _, p in c))' $cases) || fail "unreadable case description"

# CASES
mkdir -p "$out/cases" "$out/run"
python3 -c "import sys; sys.path.insert(0, 'dv/py'); import hbd_refc; hbd_refc.lib()" ||
  fail "reference model library does not build"
stale() {
  local manifest=$out/cases/$(basename "$1" .json)/case.txt dep
  for dep in "$1" dv/tb/tb_cases.py dv/py/*.py dv/model/hbd_ref_*.c dv/model/hbd_ref.h; do
    [ "$manifest" -nt "$dep" ] || return 0
  done
  return 1
}
for j in $cases; do
  if stale "$j"; then
    while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do sleep 1; done
    python3 dv/tb/tb_cases.py "$out/cases" "$j" > "$out/cases/$(basename "$j" .json).log" 2>&1 &
  fi
done
wait
for j in $cases; do
  if stale "$j"; then
    cat "$out/cases/$(basename "$j" .json).log"
    fail "case $j was not generated"
  fi
done

# BUILD
binds=$(ls dv/bind/*.sv)
verilator --binary --timing --assert -j "${ACC_BUILD_JOBS:-2}" -Wno-fatal --timescale 1ps/1ps \
  --x-initial unique --x-assign unique \
  --top-module tb_top --Mdir "$out/obj" -o Vtb_top \
  -f rtl/build_default.f \
  -f dv/tb/tb.f $binds \
  -CFLAGS "-O2 -std=c++20 -I$root/dv/model -I$root/sw -I$root/dv/tb" \
  -LDFLAGS -lquadmath \
  > "$out/build.log" 2>&1 || {
  grep -E '%Error' "$out/build.log" | head -20
  fail "testbench build failed, see $out/build.log"
}

# RUN
# Every case is one simulation of the default build in record mode 2, from
# its own random initial state.
run_one() {
  local name=$1 dir=$out/run/$1 seed start rc
  rm -rf "$dir"
  mkdir -p "$dir"
  seed=$(( $(printf '%s' "accuracy/$name" | cksum | cut -d' ' -f1) % 100000 + 1 ))
  start=$(date +%s)
  timeout "${ACC_TIMEOUT:-5400}" "$out/obj/Vtb_top" +test=case +case="$name" +cases="$out/cases" \
    +out="$dir" +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 +verilator+error+limit+1000 \
    > "$dir/sim.log" 2>&1
  rc=$?
  echo "$rc $(( $(date +%s) - start ))" > "$dir/status"
}
start=$(date +%s)
names=""
for j in $cases; do
  name=$(basename "$j" .json)
  names="$names $name"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do sleep 1; done
  run_one "$name" &
done
wait
echo "simulations took $(( $(date +%s) - start )) s on up to $jobs_max side by side"

# FIGURES
python3 dv/accuracy/accuracy.py --full=$full "$out" $names
