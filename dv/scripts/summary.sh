#!/usr/bin/env bash
# usage: summary.sh RESULTS [KNOWN_ISSUE_NAMES...]
set -u
results=$1
shift
known=" $* "

passed=0
failed=0
known_failed=0
if [ ! -s "$results" ]; then
  echo "FAIL no step recorded a result in $results"
  failed=1
else
  while read -r verdict name rest; do
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    elif [[ "$known" == *" $name "* ]]; then
      known_failed=$((known_failed + 1))
      echo "known issue: $name $rest"
    else
      failed=$((failed + 1))
      echo "FAIL $name $rest"
    fi
  done < "$results"
fi

if [ "$known_failed" -gt 0 ]; then
  echo "$known_failed failing steps are listed as known issues and do not fail the suite"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
