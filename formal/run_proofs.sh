#!/usr/bin/env bash
# Runs every task of the given SymbiYosys jobs, PARALLEL at a time, and prints one
# line a task and a closing count. Only PASS counts; a task named in KNOWN gets
# KNOWN_LIMIT seconds and is listed without failing. Tasks named in FIRST start before
# the others, so that the longest ones do not start last.
set -euo pipefail

out=$1
shift
parallel=${PARALLEL:-1}
limit=${LIMIT:-600}
known=" ${KNOWN:-} "
known_limit=${KNOWN_LIMIT:-60}
sby=${SBY:-sby}
mkdir -p "$out"

# one "job task name" line a task, task "-" for a job without tasks
list=$(for job in "$@"; do
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^#/d;/^ *$/d;p}' "$job")
  base=$(basename "$job" .sby)
  if [ -z "$tasks" ]; then
    echo "$job - $base"
  else
    for task in $tasks; do echo "$job $task ${base}_$task"; done
  fi
done)
[ -n "$list" ] || { echo "formal: no tasks"; exit 1; }

# longest first, the rest in job order
first=" ${FIRST:-} "
start_list=$(
  for name in $first; do grep -E " $name\$" <<<"$list" || true; done
  while read -r job task name; do
    [[ "$first" == *" $name "* ]] || echo "$job $task $name"
  done <<<"$list"
)

prove() {
  local job=$1 task=$2 name=$3 start=$SECONDS task_limit=$limit status
  case "$known" in *" $name "*) task_limit=$known_limit ;; esac
  TMPDIR=/tmp timeout "$task_limit" "$sby" -f -d "$out/$name" "$job" ${task/#-/} \
    >"$out/$name.log" 2>&1 || true
  status=$( (head -n 1 "$out/$name/status" 2>/dev/null || true) | cut -d ' ' -f 1)
  echo "$name ${status:-none} $((SECONDS - start))" >"$out/$name.result"
}
export -f prove
export out limit known known_limit sby

echo "$start_list" | xargs -P "$parallel" -L 1 bash -c 'prove "$@"' _

passed=0
failed=0
known_count=0
while read -r job task name; do
  read -r _ status seconds <"$out/$name.result"
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    verdict=PASS
  elif [[ "$known" == *" $name "* ]]; then
    known_count=$((known_count + 1))
    verdict="NOT PROVED, known issue ($status, log $out/$name.log)"
  else
    failed=$((failed + 1))
    verdict="FAIL ($status, log $out/$name.log)"
  fi
  echo "formal: $name $verdict $seconds s"
done <<<"$list"
echo "formal: $known_count known issues not proved"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
