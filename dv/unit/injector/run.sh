#!/bin/sh
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
builds="default small"

build_one() {
  case $1 in
    default) params="-GPIXEL_W=16 -GTILE_MAX=512 -GLANES=16 -GTREES=256 -GDEPTH=6 -GSEED=1" ;;
    small) params="-GPIXEL_W=12 -GTILE_MAX=64 -GLANES=4 -GTREES=64 -GDEPTH=4 -GSEED=2" ;;
  esac
  out="$root/build/unit/injector/$1"
  rm -rf "$out"
  mkdir -p "$out"
  # shellcheck disable=SC2086
  verilator --binary --timing --assert -j 2 \
    --x-initial unique --x-assign unique \
    -Wno-fatal -Irtl/include --top-module tb_injector $params \
    --Mdir "$out/obj" -o tb_injector -CFLAGS -O1 \
    rtl/hbd_fifo.v rtl/hbd_injector.v rtl/hbd_axi_rd.v \
    dv/bind/hbd_fifo_checker.sv dv/bind/hbd_injector_checker.sv dv/bind/hbd_axi_rd_checker.sv \
    dv/unit/injector/inj_axi_mem.sv dv/unit/injector/tb_injector.sv \
    > "$out/build.log" 2>&1
  echo $? > "$out/build.rc"
}

for build in $builds; do
  build_one "$build" &
done
wait

total_passed=0
total_failed=0
for build in $builds; do
  out="$root/build/unit/injector/$build"
  if [ "$(cat "$out/build.rc")" != 0 ]; then
    grep -E '%Error' "$out/build.log" | head -20
    echo "$build: build failed"
    total_failed=$((total_failed + 1))
    continue
  fi
  rc=0
  "$out/obj/tb_injector" +verilator+seed+1 +verilator+rand+reset+2 \
    +verilator+error+limit+1000 > "$out/run.log" 2>&1 || rc=$?
  grep -E '^(FAIL|run |tokens )|%Error' "$out/run.log" | head -60
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out/run.log" | tail -n 1)
  asserts=$(grep -c '%Error' "$out/run.log")
  if [ -z "$line" ]; then
    echo "$build: no result line (exit $rc)"
    total_failed=$((total_failed + 1))
    continue
  fi
  echo "$build: $line, $asserts assertion errors"
  failed=${line#*passed, }
  failed=${failed%% failed}
  total_passed=$((total_passed + ${line%% passed*}))
  total_failed=$((total_failed + failed + asserts))
  if [ "$rc" -ne 0 ] && [ "$failed" -eq 0 ] && [ "$asserts" -eq 0 ]; then
    total_failed=$((total_failed + 1))
  fi
done
echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
