#!/usr/bin/env bash
set -eu

if [ $# -lt 1 ]; then
  echo "usage: syn/sta.sh TOP [make variables]" >&2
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
log=$work/$top/logs/asap7/$nick/base/sta.log

# The flow's run target gives the script the same environment as its stages.
rm -f "$log"
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  DESIGN_NAME="$top" \
  WORK_HOME="$work/$top" \
  NUM_CORES="$(nproc)" \
  RUN_SCRIPT="$root/syn/sta.tcl" \
  RUN_LOG_NAME_STEM=sta \
  "$@" run > /dev/null
grep '^timing: ' "$log"
