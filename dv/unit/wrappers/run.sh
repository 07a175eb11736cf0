#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-$root/build/wrap}
tests=$root/dv/unit/wrappers
rtl=$root/rtl
models=$(ls "$root"/syn/models/*.v)
seed=7
jobs=$(nproc)

total_passed=0
total_failed=0

# run_test NAME TOP "SOURCES" "VERILATOR OPTIONS" "PLUSARGS"
run_test() {
  local name=$1 top=$2 sources=$3 options=$4 plusargs=$5
  local dir=$build/$name
  mkdir -p "$dir"

  # shellcheck disable=SC2086
  if ! verilator --binary --assert --x-initial unique --x-assign unique -j "$jobs" \
    --top-module "$top" -Mdir "$dir/obj" -o "$top" $options $sources \
    >"$dir/build.log" 2>&1; then
    echo "$name: build failed, see $dir/build.log"
    total_failed=$((total_failed + 1))
    return
  fi

  # shellcheck disable=SC2086
  "$dir/obj/$top" +verilator+rand+reset+2 +verilator+seed+$seed $plusargs >"$dir/run.log" 2>&1
  local rc=$?
  local summary
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir/run.log" | tail -n 1)
  if [ -z "$summary" ]; then
    echo "$name: no result line (exit $rc), see $dir/run.log"
    total_failed=$((total_failed + 1))
    return
  fi

  local passed failed
  passed=$(echo "$summary" | awk '{print $1}')
  failed=$(echo "$summary" | awk '{print $3}')
  if [ "$rc" -ne 0 ] && [ "$failed" -eq 0 ]; then
    failed=1
  fi
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
  if [ "$failed" -eq 0 ]; then
    echo "$name: ok, $passed checks"
  else
    echo "$name: $failed of $((passed + failed)) checks failed, see $dir/run.log"
  fi
}

# SECDED
run_test secded tb_secded \
  "$tests/tb_secded.sv $rtl/hbd_secded_enc.v $rtl/hbd_secded_dec.v" "" ""

# CRC-32 against zlib
mkdir -p "$build/crc32"
if python3 "$tests/crc32_vectors.py" "$build/crc32/vectors.txt" --seed $seed \
  >"$build/crc32/vectors.log" 2>&1; then
  run_test crc32 tb_crc32 "$tests/tb_crc32.sv $rtl/hbd_crc32.v" "" \
    "+vectors=$build/crc32/vectors.txt"
else
  echo "crc32: vector generation failed, see $build/crc32/vectors.log"
  total_failed=$((total_failed + 1))
fi

# FIFO, behavioral and on the ASAP7 macro models
fifo_sources="$tests/tb_fifo.sv $root/dv/bind/hbd_fifo_checker.sv $rtl/hbd_fifo.v $rtl/hbd_ram_1r1w.v"
run_test fifo tb_fifo "$fifo_sources" "" ""
run_test fifo_asap7 tb_fifo "$fifo_sources $models" "-DHBD_ASAP7" ""

# RAM wrappers, behavioral and tiled on the ASAP7 macro models
ram_sources="$tests/tb_ram.sv $rtl/hbd_ram_sp.v $rtl/hbd_ram_1r1w.v"
run_test ram tb_ram "$ram_sources" "" ""
run_test ram_asap7 tb_ram "$ram_sources $models" "-DHBD_ASAP7" ""

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
