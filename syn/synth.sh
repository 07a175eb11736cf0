#!/usr/bin/env bash
set -eu

if [ $# -lt 1 ]; then
  echo "usage: syn/synth.sh TOP [make variables]" >&2
  exit 2
fi
top=$1
shift

root=$(cd "$(dirname "$0")/.." && pwd)
work=${HBD_SYN_WORK:-$root/build/syn}
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"

nick=$top
for arg in "$@"; do
  case $arg in
    DESIGN_NICKNAME=*) nick=${arg#DESIGN_NICKNAME=} ;;
  esac
done

make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  DESIGN_NAME="$top" \
  WORK_HOME="$work/$top" \
  NUM_CORES="$(nproc)" \
  "$@" synth

echo "cell report: $work/$top/reports/asap7/$nick/base/synth_stat.txt"
