#!/bin/sh
# Runs the model store proof, its covers and its reach task from the repository root.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out="$root/build/store/formal"
mkdir -p "$out"
cd "$root/formal/model_store"

passed=0
failed=0
for task in prove cover reach_retiring cover_retiring; do
  # The reach task passes when its assertion fails, which sby reports as an
  # expected FAIL.
  want=PASS
  [ "$task" = reach_retiring ] && want=FAIL
  if sby -f -d "$out/$task" model_store.sby "$task" > "$out/$task.log" 2>&1 \
      && grep -q "DONE ($want" "$out/$task.log"; then
    passed=$((passed + 1))
  else
    echo "FAIL $task, see build/store/formal/$task.log"
    grep -E "Assert failed|unreached|ERROR" "$out/$task.log" | head -10
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
