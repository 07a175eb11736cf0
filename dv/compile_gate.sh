#!/bin/bash
# Usage: dv/compile_gate.sh COMMAND ...   (Verilator's makefiles call it through OBJCACHE)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)

need_kb=$((${HBD_GATE_MB:-1400} * 1024)) # resident memory one compile may reach
wait_max=${HBD_GATE_WAIT:-900}           # seconds short of memory with nothing running
attempts=3
state=${HBD_GATE_DIR:-$root/build/compile_gate}
mkdir -p "$state"

# COMPILER CACHE
# The cache lives in the build folder, so an empty or missing HOME works.
command=("$@")
if command -v ccache > /dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-20G}
  command=(ccache "$@")
fi
target=${*: -1}
errors=$(mktemp "$state/stderr.XXXXXX")
trap 'rm -f "$errors" "$state/run.$$"' EXIT

say() {
  echo "compile gate: $target: $*" >&2
}

# Memory that admitted compiles may still take. Each entry counts its figure
# less what its process tree already holds, because that part is already
# missing from MemAvailable.
outstanding_kb() {
  local entries
  entries=$(grep -H . "$state"/run.* 2> /dev/null | sed 's/^.*run\.\([0-9]*\):/\1 /')
  [ -n "$entries" ] || { echo 0; return; }
  ps -e -o pid=,ppid=,rss= | awk -v entries="$entries" '
    { parent[$1] = $2; rss[$1] = $3 }
    END {
      n = split(entries, field, /[ \n]/)
      for (i = 1; i < n; i += 2) want[field[i]] = field[i + 1]
      for (p in rss) {
        q = p
        while (q in parent && q > 1) {
          if (q in want) { held[q] += rss[p]; break }
          q = parent[q]
        }
      }
      for (q in want) if (q in rss) { left = want[q] - held[q]; if (left > 0) sum += left }
      print sum + 0
    }'
}

# ADMISSION
# Compiles are admitted one at a time under the lock. A compile waits while
# MemAvailable less the outstanding figures of the others is below its own.
# The wait limit counts only time in which no admitted compile is running,
# because a queue behind running compiles always moves on.
admit() {
  local idle_since waited=0 verdict available free running entry
  idle_since=$(date +%s)
  while :; do
    read -r verdict available free running <<< "$({
      flock -w 60 8 || exit 0
      running=0
      for entry in "$state"/run.*; do
        [ -e "$entry" ] || continue
        if grep -q compile_gate "/proc/${entry##*.}/cmdline" 2> /dev/null; then
          running=$((running + 1))
        else
          rm -f "$entry"
        fi
      done
      available=$(awk '$1 == "MemAvailable:" { print $2 }' /proc/meminfo)
      free=$((available - $(outstanding_kb)))
      verdict=wait
      if [ "$free" -ge "$need_kb" ]; then
        echo "$need_kb" > "$state/run.$$"
        verdict=go
      fi
      echo "$verdict $((available / 1024)) $((free / 1024)) $running"
    } 8> "$state/lock")"
    [ "$verdict" = go ] && return 0
    if [ -z "$verdict" ]; then
      echo "%Error: compile gate: $target: cannot take the lock in $state within 60 s" >&2
      return 1
    fi
    [ "$running" -gt 0 ] && idle_since=$(date +%s)
    if [ $(($(date +%s) - idle_since)) -ge "$wait_max" ]; then
      echo "%Error: compile gate: $target: less than $((need_kb / 1024)) MB free for $wait_max s" \
        "with no compile of this tree running (MemAvailable $available MB)" >&2
      return 1
    fi
    [ $waited = 0 ] && say "waiting for $((need_kb / 1024)) MB (MemAvailable $available MB, $free MB after the running compiles)"
    waited=1
    sleep 5
  done
}

# COMPILE
# A compile killed by SIGKILL (the kernel's out-of-memory killer) is run
# again after the gate. A compile error or any other failure is returned at
# once.
for attempt in $(seq 1 $attempts); do
  admit || exit 1
  "${command[@]}" 2> "$errors"
  rc=$?
  rm -f "$state/run.$$"
  if [ $rc -ne 137 ] && ! grep -q 'Killed signal terminated program' "$errors"; then
    cat "$errors" >&2
    exit $rc
  fi
  grep -v 'Killed signal terminated program' "$errors" >&2
  say "killed by signal 9 in attempt $attempt of $attempts"
done
echo "%Error: compile gate: $target: killed by signal 9 in each of $attempts attempts" >&2
exit 1
