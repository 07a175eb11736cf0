#!/bin/bash
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=build/coverage
jobs=${COVERAGE_JOBS:-$(nproc)}
coverage="--coverage-line --coverage-user"
started=$(date +%s)

rm -rf "$out"
mkdir -p "$out/obj" "$out/logs" "$out/data" "$out/status" "$out/inputs" "$out/runs"
: > "$out/runs.txt"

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
  # The 4096 x 4096 case serves only the full4k test, which is not in the CI set.
  for top in default small; do
    # shellcheck disable=SC2046
    generate "top_$top" python3 dv/tb/tb_cases.py "$out/inputs/top_$top/cases" \
      $(ls dv/tests/cases/top_"$top"_*.json | grep -v '_4k\.json$') &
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

binds=$(ls dv/bind/*.sv)
for top in default small; do
  # shellcheck disable=SC2086
  build "top_$top" --timing --assert -j "$jobs" -Wno-fatal --timescale 1ps/1ps \
    --x-initial unique --x-assign unique --top-module tb_top \
    -f "rtl/build_$top.f" -y rtl \
    -f dv/tb/tb.f $binds \
    -CFLAGS "-O2 -std=c++20 -I$root/dv/model -I$root/sw -I$root/dv/tb" \
    -LDFLAGS -lquadmath
done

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
# Every run keeps the seed and plusargs of its test script. The top-level
# tests go first because they are the longest.
for top in default small; do
  for test in $(bash dv/tb/run.sh "$top" --list); do
    seed=$(($(printf '%s' "$top/$test" | cksum | cut -d' ' -f1) % 100000 + 1))
    mkdir -p "$out/runs/top_${top}_$test"
    run "top_${top}_$test" "top_$top" "top_$top:$test" +test="$test" \
      +cases="$out/inputs/top_$top/cases" +out="$out/runs/top_${top}_$test" +seed=$seed \
      +verilator+seed+$seed +verilator+rand+reset+2 +verilator+error+limit+1000
  done
done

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

# REPORT
echo "builds $((built - started)) s, runs $((finished - built)) s"
python3 dv/coverage/report.py "$out" dv/coverage/exclusions.txt
