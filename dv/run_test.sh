#!/bin/bash
# Runs one named test and keeps its log; the summary decides pass or fail.
name=$1
log=$2
case $name in
  top_*) script=dv/tb/run.sh; args=${name#top_} ;;
  trigger_env) script=dv/unit/trigger/run_env.sh; args= ;;
  formal) script=formal/run.sh; args= ;;
  coverage) script=dv/coverage/run.sh; args=report ;;
  coverage_units) script=dv/coverage/run.sh; args=units ;;
  mutants) script=dv/mutants/run.sh; args= ;;
  model) script=dv/model/test/run.sh; args= ;;
  stimulus) script=dv/py/run.sh; args= ;;
  lint-* | elab) script=Makefile; args= ;;
  *)     script=dv/unit/$name/run.sh; args= ;;
esac
if [ ! -f "$script" ]; then
  echo "missing test script $script" > "$log"
  exit 0
fi
start=$(date +%s)
if [ "$script" = Makefile ]; then
  # Lint and elaboration give no count, so their exit status makes the result line.
  make --no-print-directory "$name" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ]; then echo "${name%%-*}: 1 passed, 0 failed"; else echo "${name%%-*}: 0 passed, 1 failed"; fi >> "$log"
else
  bash "$script" $args > "$log" 2>&1
  rc=$?
fi
echo "exit status $rc after $(( $(date +%s) - start )) s" >> "$log"
exit 0
