#!/bin/sh
# Builds and runs the model store unit testbench for the three builds (or the builds named) from the repository root.
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
here="$root/dv/unit/model_store"
cd "$root"

builds=${*:-default small large}

build_and_run() {
  build=$1
  case $build in
    default) params="-GPIXEL_W=16 -GTILE_MAX=512 -GLANES=16 -GTREES=256 -GDEPTH=6" quick=0 trees=256 depth=6 ;;
    small) params="-GPIXEL_W=12 -GTILE_MAX=64 -GLANES=4 -GTREES=64 -GDEPTH=4" quick=0 trees=64 depth=4 ;;
    large) params="-GPIXEL_W=16 -GTILE_MAX=1024 -GLANES=4 -GTREES=512 -GDEPTH=8" quick=1 trees=512 depth=8 ;;
  esac
  out="$root/build/store/$build"
  rm -rf "$out"
  mkdir -p "$out"

  if ! python3 "$here/make_images.py" --trees $trees --depth $depth --out "$out/images" \
      > "$out/images.log" 2>&1; then
    echo "image builder failed, see build/store/$build/images.log" > "$out/error"
    return
  fi

  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -j 2 \
      --x-initial unique --x-assign unique --unroll-count 4 \
      -Irtl/include --top-module tb_model_store $params -GQUICK=$quick \
      --output-split 8000 --output-split-cfuncs 200 \
      --Mdir "$out/obj" -o tb_model_store -CFLAGS -O1 \
      rtl/hbd_fifo.v rtl/hbd_crc32.v rtl/hbd_secded_enc.v rtl/hbd_secded_dec.v \
      rtl/hbd_loader.v rtl/hbd_scrubber.v rtl/hbd_model_store.v rtl/hbd_axi_rd.v \
      dv/bind/hbd_fifo_checker.sv dv/bind/hbd_model_store_checker.sv \
      dv/bind/hbd_axi_rd_checker.sv \
      "$here/tb_model_store.sv" \
      > "$out/build.log" 2>&1; then
    echo "testbench build failed, see build/store/$build/build.log" > "$out/error"
    return
  fi

  "$out/obj/tb_model_store" +verilator+seed+1 +verilator+rand+reset+2 \
    +verilator+error+limit+1000000 +images="$out/images" > "$out/sim.log" 2>&1
  echo $? > "$out/status"
}

for build in $builds; do
  build_and_run $build &
done
wait

total_passed=0
total_failed=0
for build in $builds; do
  out="$root/build/store/$build"
  if [ -f "$out/error" ]; then
    echo "FAIL $build: $(cat "$out/error")"
    total_failed=$((total_failed + 1))
    continue
  fi
  grep -E "FAIL|%Error" "$out/sim.log" | head -20
  summary=$(grep -E "^[0-9]+ passed, [0-9]+ failed$" "$out/sim.log" | tail -1)
  status=$(cat "$out/status" 2>/dev/null || echo missing)
  if [ -z "$summary" ]; then
    echo "FAIL $build: no summary line (exit $status), see build/store/$build/sim.log"
    total_failed=$((total_failed + 1))
    continue
  fi
  build_passed=${summary%% passed*}
  build_failed=${summary#*, }
  build_failed=${build_failed%% failed}

  # Every assertion or $error report ahead of the testbench's own summary is
  # one failed check more. The runtime prints each as a %Error line.
  errors=$(awk '/^[0-9]+ passed, [0-9]+ failed$/ { exit } /%Error/ { n++ } END { print n + 0 }' \
    "$out/sim.log")
  if [ "$errors" -ne 0 ]; then
    echo "FAIL $build: $errors assertion or \$error reports"
    build_failed=$((build_failed + errors))
  fi
  if [ "$status" != "0" ] && [ "$build_failed" -eq 0 ]; then
    echo "FAIL $build: exit $status with no failed check, see build/store/$build/sim.log"
    build_failed=1
  fi
  grep "^loader:" "$out/sim.log" | sed "s/^/$build /"
  echo "$build build: $build_passed checks passed, $build_failed failed"
  total_passed=$((total_passed + build_passed))
  total_failed=$((total_failed + build_failed))
done

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
