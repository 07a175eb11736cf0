#!/bin/bash
# Runs the trigger checker against legal and broken environments from the
# repository root. The checker must stay silent on legal traffic and fire
# exactly once per broken frame, with the assertion named for the broken rule.
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/formal/sim"
cd "$root"
mkdir -p "$build"

passed=0
failed=0

# BUILD
if ! verilator --binary --timing --assert -j 2 \
  --x-initial unique --x-assign unique \
  -Irtl/include --top-module tb_trigger_env \
  --Mdir "$build/obj" -o tb_trigger_env \
  -CFLAGS -O2 \
  rtl/hbd_trigger.v dv/bind/hbd_trigger_checker.sv dv/unit/trigger/tb_trigger_env.sv \
  > "$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi

check() {
  if [ "$1" = ok ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "FAIL  $2"
  fi
}

# Runs one scenario. expected lists assertion=count pairs, and allowed names
# assertions that may fire as a consequence of the broken rule.
run() {
  local scenario=$1 expected=$2 allowed=$3 log pair name count seen fired
  log="$build/$scenario.log"
  timeout 120 "$build/obj/tb_trigger_env" +scenario="$scenario" +verilator+seed+7 \
    +verilator+rand+reset+2 +verilator+error+limit+100000 > "$log" 2>&1
  check "$([ $? -eq 0 ] && echo ok)" "$scenario: simulation did not finish, see $log"

  fired=$(sed -n 's/.*Assertion failed in .*\.\([A-Za-z_0-9]*\): .*/\1/p' "$log" | sort | uniq -c)
  if [ "$scenario" = normal ]; then
    local line
    line=$(sed -n 's/^tb_trigger_env: checks passed=\([0-9]*\) failed=\([0-9]*\)$/\1 \2/p' "$log")
    if [ -z "$line" ]; then
      check fail "normal: no result line, see $log"
    else
      passed=$((passed + ${line% *}))
      failed=$((failed + ${line#* }))
      [ "${line#* }" != 0 ] && grep -E "^cycle|mismatch" "$log" | head -n 10
    fi
  elif ! grep -q "^tb_trigger_env: faults injected=[1-9]" "$log"; then
    check fail "$scenario: no faults were injected, see $log"
  elif [ "$scenario" != short_frame ]; then
    local late
    late=$(sed -n 's/^tb_trigger_env: late reports=\([0-9]*\) expected=\([0-9]*\) mismatches=\([0-9]*\) pin errors=\([0-9]*\)$/\1 \2 \3 \4/p' "$log")
    if [ -z "$late" ]; then
      check fail "$scenario: no late report line, see $log"
    else
      set -- $late
      check "$([ "$1" = "$2" ] && [ "$3" = 0 ] && echo ok)" \
        "$scenario: $1 late reports, $2 expected, $3 on the wrong edge"
      case $scenario in
        late | missing | stale)
          check "$([ "$2" -gt 0 ] && [ "$4" = 0 ] && echo ok)" \
            "$scenario: $2 late frames expected, $4 pin mismatches"
          ;;
      esac
    fi
  fi

  for pair in $expected; do
    name=${pair%=*}
    count=${pair#*=}
    seen=$(awk -v n="$name" '$2 == n { print $1 }' <<< "$fired")
    check "$([ "${seen:-0}" = "$count" ] && echo ok)" \
      "$scenario: $name fired ${seen:-0} times, expected $count"
  done

  while read -r count name; do
    [ -z "$name" ] && continue
    case " $expected $allowed " in
      *" $name="* | *" $name "*) ;;
      *) check fail "$scenario: unexpected $name fired $count times" ;;
    esac
  done <<< "$fired"
}

# SCENARIOS
# Each broken scenario damages 6 frames.
run normal "" ""
run missing "a_decision_in_time=6" ""
run late "a_decision_in_time=6 a_decision_timed=6" ""
run early "a_decision_timed=6" ""
run double "a_decision_timed=6" ""
run stale "a_decision_in_time=6 a_decision_frame=6" "a_decision_timed"
run short_frame "a_one_timer=6" ""
run zero_width "a_width_legal=6" "a_pulse_not_long a_pulse_width"

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
