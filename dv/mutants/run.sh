#!/bin/bash
# Usage: dv/mutants/run.sh [--check] [ID ...]   (no ID takes every row)
# --check only applies each row to a scratch copy and reports the line.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

table=dv/mutants/mutants.tsv
out=build/mutants
jobs_max=${MUTANT_JOBS:-$(($(nproc) / 2))}
[ "$jobs_max" -ge 1 ] || jobs_max=1
limit=${MUTANT_TIMEOUT:-2400} # wall-clock seconds per test run
export OBJCACHE=${OBJCACHE:-$root/dv/compile_gate.sh}
check=0
if [ "${1:-}" = --check ]; then
  check=1
  out=build/mutants/check
  shift
fi
wanted=" $* "
start_all=$(date +%s)

fail() {
  echo "$1"
  echo "0 passed, 1 failed"
  exit 1
}

# TABLE
ids=()
declare -A file line class old new test mark
while IFS=$'\t' read -r c_id c_file c_line c_class c_old c_new c_test c_mark extra; do
  case "$c_id" in '#'* | 'id '* | '') continue ;; esac
  if [ -z "$c_mark" ] || [ -n "${extra:-}" ]; then
    fail "row $c_id of $table does not have exactly eight fields"
  fi
  if [ "$wanted" != "  " ] && [[ "$wanted" != *" $c_id "* ]]; then
    continue
  fi
  ids+=("$c_id")
  file[$c_id]=$c_file
  line[$c_id]=$c_line
  class[$c_id]=$c_class
  old[$c_id]=$c_old
  new[$c_id]=$c_new
  test[$c_id]=$c_test
  mark[$c_id]=$c_mark
done <"$table"
[ ${#ids[@]} -gt 0 ] || fail "no rows selected from $table"

# SNAPSHOT
# Every run works on one copy of the tree, so edits made to it while the
# campaign runs do not reach it. The copy is made with tar rather than from
# git's file list, because git refuses a checkout owned by another user when
# no safe.directory is configured, as in a CI job with an empty HOME.
rm -rf "$out/src" "$out/run" "$out/logs"
mkdir -p "$out/src" "$out/run" "$out/logs"
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$out/src" -xf - ||
  fail "could not copy the tree to $out/src"
[ -f "$out/src/dv/mutants/mutants.tsv" ] || fail "the copy in $out/src has no mutation table"

# Changes the row's line of the copy. Fails when the old text is not on that
# line exactly once, so a row whose line moved is reported, never skipped or
# applied elsewhere.
apply() {
  local path=$1 at=$2
  [ -f "$path" ] || return 1
  OLD=$3 NEW=$4 awk -v at="$at" -v dest="$path.mutant" '
    { text[NR] = $0 }
    END {
      old = ENVIRON["OLD"]; new = ENVIRON["NEW"]; line = text[at]
      i = index(line, old)
      if (at < 1 || at > NR || i == 0 || index(substr(line, i + length(old)), old) > 0) exit 1
      text[at] = substr(line, 1, i - 1) new substr(line, i + length(old))
      for (i = 1; i <= NR; i++) print text[i] > dest
      print at
    }' "$path" && mv "$path.mutant" "$path"
}

# Kill rules: a build error or a wall-clock time-out is never a kill; a
# non-zero exit, a non-zero failed count or an assertion error is.
judge() {
  local dir=$1 log=$2 rc=$3 result fails
  if find "$dir/build" -name 'build*.log' -exec grep -l '%Error' {} + 2>/dev/null | grep -q .; then
    echo build-error
    return
  fi
  if [ "$rc" -eq 124 ]; then
    echo timeout
    return
  fi
  if [ "$rc" -eq 137 ]; then
    echo aborted
    return
  fi
  result=$(grep -E '[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  fails=$(echo "$result" | sed -n 's/.* \([0-9][0-9]*\) failed$/\1/p')
  if [ "$rc" -ne 0 ] || { [ -n "$fails" ] && [ "$fails" -ne 0 ]; } ||
    grep -q -E '%Error|Assertion failed' "$log"; then
    echo killed
  elif [ -z "$result" ]; then
    echo no-result
  else
    echo survived
  fi
}

# A simulation that has printed an assertion or runtime error has killed its
# mutant, so the rest of the test is not run.
runtime_error() {
  local dir=$1 log=$2
  if find "$dir/build" -name 'build*.log' -exec grep -l '%Error' {} + 2>/dev/null | grep -q .; then
    return 1
  fi
  find "$dir/build" \( -name 'run*.log' -o -name 'sim.log' \) -exec grep -l -E '\[[0-9]+\] %(Error|Fatal)' {} + 2>/dev/null | grep -q . ||
    grep -q -E '\[[0-9]+\] %(Error|Fatal)' "$log"
}
export -f runtime_error

# One job: NAME KIND (base, mutant or proof), with the row id for the last two.
job() {
  local name=$1 kind=$2 id=${3:-} dir=$out/run/$1 log=$out/logs/$1.log
  local begin rc at=- verdict cmd proof
  begin=$(date +%s)
  cp -a "$out/src" "$dir"
  if [ "$kind" = base ]; then
    cmd=${base_cmd[$name]}
  else
    cmd=${test[$id]}
    if ! at=$(apply "$dir/${file[$id]}" "${line[$id]}" "${old[$id]}" "${new[$id]}"); then
      echo "$id: old text not found exactly once at ${file[$id]}:${line[$id]}" >"$log"
      echo "apply-error - 0" >"$out/logs/$name.status"
      rm -rf "$dir"
      return
    fi
  fi
  if [ "$kind" = proof ]; then
    # The proof compares the snapshot's file (gold) with the mutated copy (gate).
    proof=${mark[$id]#equivalent }
    proof=${proof%%:*}
    mkdir -p "$dir/build/mutants/gold/$(dirname "${file[$id]}")"
    cp "$out/src/${file[$id]}" "$dir/build/mutants/gold/${file[$id]}"
    (cd "$dir/$(dirname "$proof")" &&
      timeout "$limit" sby -f --prefix "$root/$dir/build/mutants/proof" "$(basename "$proof")" </dev/null) >"$log" 2>&1
    rc=$?
    if [ "$rc" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log" && ! grep -q 'DONE (\(UNKNOWN\|FAIL\|ERROR\|TIMEOUT\)' "$log"; then
      verdict=equivalent
    else
      verdict=proof-failed
    fi
  else
    # timeout(1) puts the test in a process group of its own. A mutant's
    # watcher runs inside that group and stops it with kill 0, so no signal is
    # ever sent to a process number that may have been freed and reused.
    { (cd "$dir" && exec timeout "$limit" bash -c '
      if [ "$1" = mutant ]; then
        while [ ! -e "$2/.test_done" ]; do
          sleep 2
          if runtime_error "$2" "$3"; then
            : >"$2/.test_stopped"
            kill -TERM 0
          fi
        done &
      fi
      bash -c "$0" </dev/null
      rc=$?
      : >"$2/.test_done"
      wait
      exit $rc' "$cmd" "$kind" "$root/$dir" "$root/$log" </dev/null); } >"$log" 2>&1
    rc=$?
    if [ "$kind" = base ]; then
      verdict=unclean
      if [ "$(judge "$dir" "$log" "$rc")" = survived ] && ! runtime_error "$dir" "$log"; then
        verdict=clean
      fi
    elif [ -e "$dir/.test_stopped" ]; then
      echo "stopped after the first runtime error" >>"$log"
      verdict=killed
    else
      verdict=$(judge "$dir" "$log" "$rc")
    fi
  fi
  echo "$verdict $at $(($(date +%s) - begin))" >"$out/logs/$name.status"
  [ "${MUTANT_KEEP:-0}" = 1 ] || rm -rf "$dir"
}

if [ $check = 1 ]; then
  bad=0
  for id in "${ids[@]}"; do
    scratch=$out/run/check/${file[$id]}
    mkdir -p "$(dirname "$scratch")"
    cp "$out/src/${file[$id]}" "$scratch" 2>/dev/null
    if [ -f "$scratch" ] && at=$(apply "$scratch" "${line[$id]}" "${old[$id]}" "${new[$id]}"); then
      echo "$id ${file[$id]}:$at: $(sed -n "${at}p" "$scratch" | sed 's/^ *//')"
    else
      echo "$id ${file[$id]}:${line[$id]}: FAIL old text not found exactly once on this line"
      bad=$((bad + 1))
    fi
  done
  rm -rf "$out/run/check"
  echo "$((${#ids[@]} - bad)) passed, $bad failed"
  [ $bad -eq 0 ]
  exit
fi

launch() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs_max" ]; do sleep 1; done
  "$@" &
}

# RUNS
# Each test first runs once on the unmutated copy. A kill counts only when
# that baseline passes.
declare -A base_of base_cmd
n_base=0
for id in "${ids[@]}"; do
  [[ "${mark[$id]}" == equivalent* ]] && continue
  cmd=${test[$id]}
  for name in "${!base_cmd[@]}"; do
    [ "${base_cmd[$name]}" = "$cmd" ] && base_of[$id]=$name
  done
  if [ -z "${base_of[$id]:-}" ]; then
    n_base=$((n_base + 1))
    name=$(printf 'base%02d' $n_base)
    base_cmd[$name]=$cmd
    base_of[$id]=$name
  fi
done
for name in $(printf '%s\n' "${!base_cmd[@]}" | sort); do
  launch job "$name" base
done
for id in "${ids[@]}"; do
  if [[ "${mark[$id]}" == equivalent* ]]; then
    launch job "$id" proof "$id"
  else
    launch job "$id" mutant "$id"
  fi
done
wait

# SUMMARY
for name in $(printf '%s\n' "${!base_cmd[@]}" | sort); do
  read -r verdict _ secs <"$out/logs/$name.status" 2>/dev/null || verdict=missing
  if [ "$verdict" != clean ]; then
    echo "baseline $name ($verdict, see $out/logs/$name.log): ${base_cmd[$name]}"
  fi
done

killed=0
survived=0
waived=0
equivalent=0
broken=0
passed=0
failed=0
printf '%s\t%s\t%s\t%s\t%s\n' id verdict line seconds table >"$out/results.tsv"
for id in "${ids[@]}"; do
  verdict=missing
  at=-
  secs=0
  read -r verdict at secs <"$out/logs/$id.status" 2>/dev/null
  base=${base_of[$id]:-}
  if [ -n "$base" ] && [ "$verdict" = killed ]; then
    read -r bverdict _ <"$out/logs/$base.status" 2>/dev/null || bverdict=missing
    [ "$bverdict" = clean ] || verdict=baseline-failed
  fi
  case "$verdict" in
    killed)
      killed=$((killed + 1))
      passed=$((passed + 1))
      ;;
    equivalent)
      equivalent=$((equivalent + 1))
      passed=$((passed + 1))
      ;;
    survived)
      if [[ "${mark[$id]}" == "waived: "?* ]]; then
        verdict=waived
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
        failed=$((failed + 1))
      fi
      ;;
    *)
      broken=$((broken + 1))
      failed=$((failed + 1))
      ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$verdict" "$at" "$secs" "${mark[$id]}" >>"$out/results.tsv"
  note=""
  recorded=${mark[$id]%% *}
  [ "$verdict" != "${recorded%:}" ] && note=" (table: ${mark[$id]})"
  printf '%s %-9s %s:%s %s, %s s: %s%s\n' "$id" "${class[$id]}" "${file[$id]}" "$at" \
    "${test[$id]}" "$secs" "$verdict" "$note"
done

if [ $waived -gt 2 ]; then
  echo "more than two survivors are waived"
  failed=$((failed + waived - 2))
fi
echo "killed $killed, survived $survived, waived $waived, equivalent $equivalent, not judged $broken"
echo "wall time $(($(date +%s) - start_all)) s with $jobs_max jobs"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
