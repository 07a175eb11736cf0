#!/bin/bash
# Runs every SymbiYosys task under formal/ and ends with "N passed, M failed".
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/formal
limit=${FORMAL_TIMEOUT:-300}
passed=0
failed=0

finish() {
  echo "$passed passed, $failed failed"
  if [ "$failed" -ne 0 ] || [ "$passed" -eq 0 ]; then
    exit 1
  fi
  exit 0
}

# TOOLS
for tool in sby yosys timeout; do
  if ! command -v "$tool" > /dev/null 2>&1; then
    echo "FAIL  $tool not found on PATH"
    failed=$((failed + 1))
  fi
done
[ "$failed" -ne 0 ] && finish

shopt -s nullglob
files=(formal/*/*.sby)
if [ ${#files[@]} -eq 0 ]; then
  echo "FAIL  no formal/*/*.sby found"
  failed=1
  finish
fi

# Value of an [options] key in a preprocessed .sby, empty when absent
option() {
  awk -v key="$2" '
    /^\[/ { in_opt = ($0 == "[options]"); next }
    in_opt && $1 == key { $1 = ""; sub(/ *#.*$/, ""); sub(/^ +/, ""); print; exit }
  ' <<< "$1"
}

# First engine line of a preprocessed .sby
engine() {
  awk '/^\[/ { in_eng = ($0 == "[engines]"); next } in_eng && NF && $1 !~ /^#/ { print; exit }' <<< "$1"
}

# Source paths of the [files] section, one per line
sources() {
  awk '/^\[/ { in_files = ($0 == "[files]"); next } in_files && NF && $1 !~ /^#/ { print $NF }' <<< "$1"
}

# Folder that every source path is relative to: the .sby file's own folder
# (the sby convention) or the repository root. Empty when neither holds.
source_dir() {
  local cfg=$1 dir=$2 candidate path ok
  for candidate in "$dir" .; do
    ok=1
    while read -r path; do
      [ -z "$path" ] && continue
      [ -e "$candidate/$path" ] || ok=0
    done <<< "$(sources "$cfg")"
    if [ "$ok" -eq 1 ]; then
      echo "$candidate"
      return
    fi
  done
}

run_task() {
  local sby_file=$1 task=$2
  local unit name label workdir log cfg mode depth expect eng bound
  local rundir start rc status seconds shown
  unit=$(basename "$(dirname "$sby_file")")
  name=$(basename "$sby_file" .sby)
  if [ -n "$task" ]; then
    label="$unit/$name:$task"
    workdir="$out/$unit/${name}_$task"
  else
    label="$unit/$name"
    workdir="$out/$unit/$name"
  fi
  workdir="$root/$workdir"
  log="$workdir.log"
  mkdir -p "$out/$unit"

  if ! cfg=$(sby --dumpcfg "$sby_file" $task 2>&1); then
    echo "FAIL  $label  cannot read the configuration: $cfg"
    return 1
  fi
  mode=$(option "$cfg" mode)
  depth=$(option "$cfg" depth)
  expect=$(option "$cfg" expect)
  eng=$(engine "$cfg")
  rundir=$(source_dir "$cfg" "$(dirname "$sby_file")")
  if [ -z "$rundir" ]; then
    echo "FAIL  $label  a source in [files] exists neither beside the .sby nor from the root"
    return 1
  fi

  # A bounded task must name its depth, so the note below is never a default.
  case $mode in
    prove) bound="prove, unbounded" ;;
    live) bound="live, unbounded" ;;
    bmc | cover)
      if [ -z "$depth" ]; then
        echo "FAIL  $label  $mode task states no depth in its .sby"
        return 1
      fi
      if [ "$mode" = bmc ]; then
        bound="bmc, bounded to depth $depth"
      else
        bound="cover to depth $depth"
      fi
      ;;
    *)
      echo "FAIL  $label  unknown mode '$mode'"
      return 1
      ;;
  esac

  start=$(date +%s)
  (cd "$rundir" && timeout -k 15 "$limit" sby -f "$root/$sby_file" -d "$workdir" $task) \
    > "$log" 2>&1
  rc=$?
  seconds=$(($(date +%s) - start))
  status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$log" | tail -n 1)
  shown=$status
  [ -n "$expect" ] && shown="$status as expected ($expect)"

  # sby exits 0 only for a status its .sby expects (PASS unless it sets expect).
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    echo "FAIL  $label  killed after $limit s  ($bound, $eng)"
    return 1
  elif [ "$rc" -eq 0 ] && [ -n "$status" ]; then
    echo "PASS  $label  $shown  ($bound, $eng)  $seconds s"
    return 0
  fi
  echo "FAIL  $label  ${status:-no result} rc=$rc  ($bound, $eng)  $seconds s, log ${log#"$root"/}"
  grep -E "failed assertion|unreached cover|ERROR" "$log" | sed 's/^.*\] /      /' | head -n 5
  return 1
}

# TASKS
# Tasks run side by side in a pool of FORMAL_JOBS and report in file order.
# Each keeps its own wall-clock limit.
jobs_max=${FORMAL_JOBS:-$(nproc)}
results=$out/results
rm -rf "$results"
mkdir -p "$results"
order=()
start_task() {
  local result=$results/${#order[@]}
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do sleep 1; done
  order+=("$result")
  (
    run_task "$1" "$2" > "$result.txt" 2>&1
    echo $? > "$result.rc"
  ) &
}

for sby_file in "${files[@]}"; do
  if ! tasks=$(sby --dumptasks "$sby_file" 2>&1); then
    echo "FAIL  $sby_file  cannot read the task list: $tasks"
    failed=$((failed + 1))
    continue
  fi
  if [ -z "$tasks" ]; then
    start_task "$sby_file" ""
  else
    for task in $tasks; do
      start_task "$sby_file" "$task"
    done
  fi
done
wait

for result in "${order[@]}"; do
  cat "$result.txt" 2>/dev/null
  if [ "$(cat "$result.rc" 2>/dev/null)" = 0 ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

finish
