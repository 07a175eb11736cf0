#!/bin/sh
# Runs the recorder proof and its cover check from the repository root.
set -e
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
for task in prove cover; do
  sby -f formal/recorder/recorder.sby -d "build/regs/formal/recorder_$task" $task \
    > "build/regs/formal/recorder_$task.log" 2>&1 || true
  if grep -q "DONE (PASS" "build/regs/formal/recorder_$task.log"; then
    echo "recorder $task: PASS"
  else
    tail -20 "build/regs/formal/recorder_$task.log"
    echo "recorder $task: FAIL"
    exit 1
  fi
done
