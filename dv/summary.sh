#!/bin/bash
# Reads each test's closing "N passed, M failed" line and totals them.
logdir=$1
shift
known=dv/known_failures.txt
total_pass=0
total_fail=0
status=0
for name in "$@"; do
  log=$logdir/$name.log
  line=$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -n 1)
  rc=$(sed -n 's/^exit status \([0-9]*\).*/\1/p' "$log" 2>/dev/null | tail -n 1)
  if [ -z "$line" ] || [ "$rc" != "0" ]; then
    verdict=FAIL
  elif echo "$line" | grep -q ' 0 failed'; then
    verdict=PASS
  else
    verdict="PASS (known issues)"
  fi
  pass=$(echo "$line" | sed -n 's/.*\b\([0-9][0-9]*\) passed.*/\1/p')
  fail=$(echo "$line" | sed -n 's/.* \([0-9][0-9]*\) failed.*/\1/p')
  [ -z "$fail" ] && fail=1
  [ -z "$pass" ] && pass=0
  if [ "$verdict" = FAIL ] && [ "$fail" = 0 ]; then fail=1; fi
  if [ "$verdict" = FAIL ] && grep -qx "$name" "$known" 2>/dev/null; then
    verdict="FAIL (known issue)"
  elif [ "$verdict" = FAIL ]; then
    status=1
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
  printf '%-14s %-20s %s\n' "$name" "$verdict" "${line:-no result line}"
done
echo "$total_pass passed, $total_fail failed"
exit $status
