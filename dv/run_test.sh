#!/bin/bash
# Runs one named test and keeps its log; the summary decides pass or fail.
name=$1
log=$2
case $name in
  top_*) script=dv/tb/run.sh; args=${name#top_} ;;
  trigger_env) script=dv/unit/trigger/run_env.sh; args= ;;
  formal) script=formal/run.sh; args= ;;
  model) script=dv/model/test/run.sh; args= ;;
  stimulus) script=dv/py/run.sh; args= ;;
  *)     script=dv/unit/$name/run.sh; args= ;;
esac
if [ ! -f "$script" ]; then
  echo "missing test script $script" > "$log"
  exit 0
fi
start=$(date +%s)
bash "$script" $args > "$log" 2>&1
echo "exit status $? after $(( $(date +%s) - start )) s" >> "$log"
exit 0
