#!/bin/bash
# Usage: dv/coverage/run.sh [units | report]   (no argument runs both, with the top-level sets between)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

phase=${1:-all}
out=build/coverage
jobs=${COVERAGE_JOBS:-$(nproc)}
coverage="--coverage-line --coverage-user"
tops="default small"

# TOP-LEVEL DATA
# The default and small sets are the runs of dv/tb/run.sh under TB_COVERAGE=1.
# A test's data is merged only when it is newer than the unit phase's start,
# so data left from an earlier tree never counts and its run fails instead.
import_top() {
  local top=$1 tb=build/tb/$1 test name rc
  ln -sfn "$root/$tb/obj_coverage" "$out/obj/top_$top"
  cat "$tb/obj_coverage/build.rc" > "$out/status/top_$top.build" 2>/dev/null ||
    echo missing > "$out/status/top_$top.build"
  for test in $(bash dv/tb/run.sh "$top" --list); do
    name=top_${top}_$test
    echo "$name top_$top top_$top:$test" >> "$out/runs.txt"
    rc=missing
    [ -f "$tb/$test/status" ] && read -r rc _ < "$tb/$test/status"
    echo "$rc" > "$out/status/$name.run"
    rm -f "$out/logs/$name.log" "$out/data/$name.dat"
    [ -f "$tb/$test/sim.log" ] && cp "$tb/$test/sim.log" "$out/logs/$name.log"
    if [ "$tb/$test/coverage.dat" -nt "$out/started" ]; then
      ln -s "$root/$tb/$test/coverage.dat" "$out/data/$name.dat"
    fi
  done
}

report() {
  if [ ! -f "$out/started" ]; then
    echo "no unit coverage runs in $out"
    echo "0 passed, 1 failed"
    return 1
  fi
  sed -i '/^top_/d' "$out/runs.txt"
  for top in $tops; do
    import_top "$top"
  done
  python3 dv/coverage/report.py "$out" dv/coverage/exclusions.txt
}

case $phase in
  report)
    report
    exit
    ;;
  all | units) ;;
  *)
    echo "unknown phase $phase"
    echo "0 passed, 1 failed"
    exit 1
    ;;
esac

started=$(date +%s)
rm -rf "$out"
mkdir -p "$out/obj" "$out/logs" "$out/data" "$out/status" "$out/inputs"
: > "$out/runs.txt"
: > "$out/started"

export OBJCACHE=${OBJCACHE:-$root/dv/compile_gate.sh}

# JOB POOL
slot() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do sleep 1; done
}

# build NAME VERILATOR-ARGUMENTS...
build() {
  local name=$1
  shift
  slot
  (
    verilator --binary $coverage --Mdir "$out/obj/$name" -o sim "$@" \
      dv/coverage/exit_hook.cpp -LDFLAGS -Wl,--wrap=exit > "$out/logs/$name.build.log" 2>&1
    echo $? > "$out/status/$name.build"
  ) &
}

# run NAME BUILD SUITE PLUSARGS...
# SUITE is the name the run has in dv/known_failures.txt.
run() {
  local name=$1 build=$2
  echo "$1 $2 $3" >> "$out/runs.txt"
  shift 3
  slot
  (
    local rc=build
    if [ "$(cat "$out/status/$build.build" 2>/dev/null)" = 0 ]; then
      timeout 3600 "$out/obj/$build/sim" "$@" \
        +verilator+coverage+file+"$out/data/$name.dat" > "$out/logs/$name.log" 2>&1
      rc=$?
    fi
    echo "$rc" > "$out/status/$name.run"
  ) &
}

# INPUTS
# Generated the same way as the test scripts do, into this flow's own folder.
# They run as one pool job beside the builds.
# generate NAME COMMAND...
generate() {
  local name=$1
  shift
  "$@" > "$out/logs/inputs_$name.log" 2>&1
  echo $? > "$out/status/inputs_$name.build"
}

(
  generate crc32 python3 dv/unit/wrappers/crc32_vectors.py "$out/inputs/crc32_vectors.txt" --seed 7 &
  for store in default:256:6 small:64:4 large:512:8; do
    set -- ${store//:/ }
    generate "store_$1" python3 dv/unit/model_store/make_images.py --trees "$2" --depth "$3" \
      --out "$out/inputs/store_$1" &
  done
  wait
) &

{
  echo "package hbd_regs_h;"
  sed -n -E \
    -e "s/^#define (HBD_[A-Z0-9_]+)[[:space:]]+0x([0-9A-Fa-f]+)u?[[:space:]]*$/  localparam int unsigned \1 = 32'h\2;/p" \
    -e "s/^#define (HBD_[A-Z0-9_]+)[[:space:]]+([0-9]+)u?[[:space:]]*$/  localparam int unsigned \1 = \2;/p" \
    sw/hbd_regs.h
  echo "endpackage"
} > "$out/inputs/hbd_regs_h.sv"
grep -q HBD_REG_CNT_DECIDED "$out/inputs/hbd_regs_h.sv"
echo $? > "$out/status/inputs_regs.build"

# BUILDS
# The longest builds start first. Output splitting and the -j values differ
# from the test scripts only to shorten the build.
unit="--timing --assert -j 2 --x-initial unique --x-assign unique -Irtl/include"
wrap="--assert -j 2 --x-initial unique --x-assign unique"
tests=dv/unit

# shellcheck disable=SC2086
build features $unit -j 4 -Idv/model \
  --output-split 8000 --output-split-cfuncs 200 --top-module tb_features \
  -GPIXEL_W=16 -GTILE_MAX=512 -GLANES=16 -GTREES=256 -GDEPTH=6 \
  -CFLAGS "-O2 -I$root/dv/model -I$root/dv/unit/log2" -LDFLAGS -lquadmath -LDFLAGS -lm \
  rtl/hbd_ram_sp.v rtl/hbd_fifo.v rtl/hbd_lzc.v rtl/hbd_norm.v \
  rtl/hbd_mul_wide.v rtl/hbd_div.v rtl/hbd_log2_rom.v rtl/hbd_log2.v \
  rtl/hbd_features_adder.v rtl/hbd_features_shape.v rtl/hbd_features_flux.v \
  rtl/hbd_history.v rtl/hbd_features.v \
  dv/bind/hbd_fifo_checker.sv dv/bind/hbd_div_checker.sv dv/bind/hbd_log2_checker.sv \
  dv/bind/hbd_history_checker.sv dv/bind/hbd_features_checker.sv \
  $tests/features/tb_features.sv $tests/features/features_tb.c \
  dv/model/hbd_ref_features.c dv/model/hbd_ref_moments.c

for lane in 4:64:4 16:256:6 4:512:8 16:64:5 8:128:7; do
  set -- ${lane//:/ }
  # shellcheck disable=SC2086
  build "lane_l$1_t$2_d$3" $unit -Wno-fatal --top-module tb_scorer \
    --output-split 8000 --output-split-cfuncs 200 \
    -GLANES=$1 -GTREES=$2 -GDEPTH=$3 -CFLAGS -O2 \
    rtl/hbd_scorer.v rtl/hbd_tree_lane.v rtl/hbd_lane_level.v rtl/hbd_lane_leaf.v \
    rtl/hbd_ram_sp.v rtl/hbd_ram_1r1w.v rtl/hbd_fifo.v rtl/hbd_secded_dec.v \
    dv/bind/hbd_fifo_checker.sv dv/bind/hbd_scorer_checker.sv \
    dv/bind/hbd_tree_lane_checker.sv \
    $tests/lane/tb_scorer.sv $tests/lane/lane_ref.c
done

for store in default small large; do
  case $store in
    default) params="-GPIXEL_W=16 -GTILE_MAX=512 -GLANES=16 -GTREES=256 -GDEPTH=6 -GQUICK=0" ;;
    small) params="-GPIXEL_W=12 -GTILE_MAX=64 -GLANES=4 -GTREES=64 -GDEPTH=4 -GQUICK=0" ;;
    large) params="-GPIXEL_W=16 -GTILE_MAX=1024 -GLANES=4 -GTREES=512 -GDEPTH=8 -GQUICK=1" ;;
  esac
  # shellcheck disable=SC2086
  build "model_store_$store" $unit --top-module tb_model_store $params \
    --output-split 8000 --output-split-cfuncs 200 -CFLAGS -O1 \
    rtl/hbd_fifo.v rtl/hbd_crc32.v rtl/hbd_secded_enc.v rtl/hbd_secded_dec.v \
    rtl/hbd_loader.v rtl/hbd_scrubber.v rtl/hbd_model_store.v rtl/hbd_axi_rd.v \
    dv/bind/hbd_fifo_checker.sv dv/bind/hbd_model_store_checker.sv \
    dv/bind/hbd_axi_rd_checker.sv \
    $tests/model_store/tb_model_store.sv
done

for ensemble in 16:64:6 16:256:6 8:128:6 4:512:6; do
  set -- ${ensemble//:/ }
  # shellcheck disable=SC2086
  build "ensemble_l$1_t$2_d$3" $unit -Wno-fatal --top-module tb_ensemble \
    -GLANES=$1 -GTREES=$2 -GDEPTH=$3 -CFLAGS -O2 \
    rtl/hbd_ensemble.v rtl/hbd_class_sum.v rtl/hbd_fifo.v rtl/hbd_ram_1r1w.v \
    dv/bind/hbd_fifo_checker.sv dv/bind/hbd_ensemble_checker.sv \
    $tests/ensemble/tb_ensemble.sv $tests/ensemble/ens_ref.c
done

for trigger in 16:256:6 4:512:8; do
  set -- ${trigger//:/ }
  # shellcheck disable=SC2086
  build "trigger_l$1_t$2_d$3" $unit -Wno-fatal --top-module tb_trigger \
    -GLANES=$1 -GTREES=$2 -GDEPTH=$3 -CFLAGS -O2 \
    rtl/hbd_trigger.v dv/bind/hbd_trigger_checker.sv $tests/trigger/tb_trigger.sv
done

for moments in default:16:512 large:16:1024 small:12:64; do
  set -- ${moments//:/ }
  # shellcheck disable=SC2086
  build "moments_$1" $unit --top-module tb_moments -GPIXEL_W=$2 -GTILE_MAX=$3 -CFLAGS -O2 \
    rtl/hbd_ingress.v rtl/hbd_moments.v rtl/hbd_moments_beat.v rtl/hbd_moments_seg.v \
    rtl/hbd_moments_mul.v rtl/hbd_moments_acc.v \
    dv/bind/hbd_ingress_checker.sv dv/bind/hbd_moments_checker.sv \
    $tests/moments/tb_moments.sv $tests/moments/moments_ref.c
done

for regs in default large; do
  params=
  [ $regs = large ] && params="-GLANES=4 -GTREES=512 -GDEPTH=8 -GTILE_MAX=1024"
  # shellcheck disable=SC2086
  build "regs_$regs" $unit --top-module tb_regs $params -CFLAGS -O0 \
    "$out/inputs/hbd_regs_h.sv" rtl/hbd_regs_check.v rtl/hbd_regs_counters.v rtl/hbd_regs_apb.v \
    rtl/hbd_regs_frame.v rtl/hbd_regs_control.v rtl/hbd_regs.v \
    dv/bind/hbd_regs_checker.sv $tests/regs/tb_regs.sv
done

# shellcheck disable=SC2086
build recorder $unit --top-module tb_recorder -CFLAGS -O0 \
  rtl/hbd_ram_1r1w.v rtl/hbd_recorder.v dv/bind/hbd_recorder_checker.sv \
  $tests/recorder/tb_recorder.sv

for injector in default small; do
  case $injector in
    default) params="-GPIXEL_W=16 -GTILE_MAX=512 -GLANES=16 -GTREES=256 -GDEPTH=6 -GSEED=1" ;;
    small) params="-GPIXEL_W=12 -GTILE_MAX=64 -GLANES=4 -GTREES=64 -GDEPTH=4 -GSEED=2" ;;
  esac
  # shellcheck disable=SC2086
  build "injector_$injector" $unit -Wno-fatal --top-module tb_injector $params -CFLAGS -O1 \
    rtl/hbd_fifo.v rtl/hbd_injector.v rtl/hbd_axi_rd.v \
    dv/bind/hbd_fifo_checker.sv dv/bind/hbd_injector_checker.sv dv/bind/hbd_axi_rd_checker.sv \
    $tests/injector/inj_axi_mem.sv $tests/injector/tb_injector.sv
done

for arith in mul_wide div log2; do
  case $arith in
    mul_wide) sources="rtl/hbd_mul_wide.v" libs= ;;
    div) sources="rtl/hbd_norm.v rtl/hbd_div.v dv/bind/hbd_div_checker.sv" libs= ;;
    log2) sources="rtl/hbd_lzc.v rtl/hbd_norm.v rtl/hbd_log2_rom.v rtl/hbd_log2.v
      dv/bind/hbd_log2_checker.sv" libs="-LDFLAGS -lquadmath" ;;
  esac
  reference=$(ls $tests/$arith/*_ref.c)
  # shellcheck disable=SC2086
  build "$arith" $unit --top-module "tb_$arith" -CFLAGS -O2 $libs \
    $sources $tests/$arith/tb_$arith.sv $reference
done

models=$(ls syn/models/*.v)
fifo_sources="$tests/wrappers/tb_fifo.sv dv/bind/hbd_fifo_checker.sv rtl/hbd_fifo.v rtl/hbd_ram_1r1w.v"
ram_sources="$tests/wrappers/tb_ram.sv rtl/hbd_ram_sp.v rtl/hbd_ram_1r1w.v"
# shellcheck disable=SC2086
{
  build wrap_secded $wrap --top-module tb_secded \
    $tests/wrappers/tb_secded.sv rtl/hbd_secded_enc.v rtl/hbd_secded_dec.v
  build wrap_crc32 $wrap --top-module tb_crc32 $tests/wrappers/tb_crc32.sv rtl/hbd_crc32.v
  build wrap_fifo $wrap --top-module tb_fifo $fifo_sources
  build wrap_fifo_asap7 $wrap --top-module tb_fifo -DHBD_ASAP7 $fifo_sources $models
  build wrap_ram $wrap --top-module tb_ram $ram_sources
  build wrap_ram_asap7 $wrap --top-module tb_ram -DHBD_ASAP7 $ram_sources $models
}
wait
built=$(date +%s)

# RUNS
# Every run keeps the seed and plusargs of its test script.
plain="+verilator+seed+1 +verilator+rand+reset+2 +verilator+error+limit+1000 +verilator+quiet"
score="+verilator+seed+1 +verilator+rand+reset+2 +verilator+error+limit+100"
wrapped="+verilator+rand+reset+2 +verilator+seed+7"
# shellcheck disable=SC2086
{
  for store in default small large; do
    run "model_store_$store" "model_store_$store" model_store +verilator+seed+1 \
      +verilator+rand+reset+2 +verilator+error+limit+1000000 +images="$out/inputs/store_$store"
  done
  run features features features $plain
  for build in lane_l4_t64_d4 lane_l16_t256_d6 lane_l4_t512_d8 lane_l16_t64_d5 lane_l8_t128_d7 \
    ensemble_l16_t64_d6 ensemble_l16_t256_d6 ensemble_l8_t128_d6 ensemble_l4_t512_d6 \
    trigger_l16_t256_d6 trigger_l4_t512_d8; do
    run "$build" "$build" "${build%%_*}" $score
  done
  for moments in default large small; do
    run "moments_$moments" "moments_$moments" moments +suite=$moments $plain
  done
  for build in regs_default regs_large recorder mul_wide div log2; do
    suite=${build%_default}
    run "$build" "$build" "${suite%_large}" $plain
  done
  for build in injector_default injector_small; do
    run "$build" "$build" injector +verilator+seed+1 +verilator+rand+reset+2 \
      +verilator+error+limit+1000
  done
  run wrap_crc32 wrap_crc32 wrappers $wrapped +vectors="$out/inputs/crc32_vectors.txt"
  for build in wrap_secded wrap_fifo wrap_fifo_asap7 wrap_ram wrap_ram_asap7; do
    run "$build" "$build" wrappers $wrapped
  done
}
wait
finished=$(date +%s)
echo "unit builds $((built - started)) s, runs $((finished - built)) s"
[ "$phase" = units ] && exit 0

# TOP-LEVEL RUNS
for top in $tops; do
  TB_COVERAGE=1 TB_JOBS=${TB_JOBS:-$jobs} bash dv/tb/run.sh "$top" > "$out/logs/tb_$top.log" 2>&1
done
report
