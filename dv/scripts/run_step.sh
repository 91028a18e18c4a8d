#!/usr/bin/env bash
# usage: run_step.sh RESULTS NAME LOG KIND TIMEOUT COMMAND...
# KIND "tb" also needs the testbench's own "N passed, 0 failed" line with N above 0.
# MEASURE_TARGET, when set, names the make target in the measure lines it prints.
set -u
results=$1
name=$2
log=$3
kind=$4
limit=$5
shift 5

mkdir -p "$(dirname "$log")" "$(dirname "$results")"
echo "== $name"
start=$SECONDS
timeout "$limit" "$@" > "$log" 2>&1
status=$?
elapsed=$((SECONDS - start))

reason=""
if [ "$status" -eq 124 ]; then
  reason="wall-clock limit of ${limit} s"
elif [ "$status" -ne 0 ]; then
  reason="exit status $status"
fi

if [ "$kind" = tb ]; then
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [ -z "$summary" ]; then
    reason=${reason:-"no check summary in the log"}
  else
    passed=${summary%% passed*}
    failed=${summary#*, }
    failed=${failed%% failed}
    if [ "$failed" -ne 0 ] || [ "$passed" -eq 0 ]; then
      reason=${reason:-"testbench reports $summary"}
    fi
  fi
  if [ -n "${MEASURE_TARGET:-}" ]; then
    grep -E '^measure: ' "$log" | sed "s/^measure: /  measure ($MEASURE_TARGET): /"
  else
    grep -E '^measure: ' "$log" | sed "s/^/  /"
  fi
fi

if [ -z "$reason" ]; then
  echo "PASS $name" >> "$results"
  echo "   pass (${elapsed} s)"
else
  echo "FAIL $name ($reason, log $log)" >> "$results"
  echo "   FAIL: $reason, log $log (${elapsed} s)"
  grep -E '^(FAIL|%Error|%Fatal|Error)' "$log" | head -n 5 | sed "s/^/   /"
  tail -n 3 "$log" | sed "s/^/   | /"
fi
exit 0
