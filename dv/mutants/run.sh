#!/usr/bin/env bash
# Runs mutants from mutants.tsv, each on its own copy of the tree. These are
# deliberate test bugs. A mutant is killed only when its test fails after the
# mutated copy built; a build error or a wall-clock time-out is no kill.
# A row whose test is equiv is proved equivalent by equiv.sh instead of a test,
# and counts as passed but never as killed.
# Usage: run.sh [ID ...]   (default: every row whose test is in MUTANT_TESTS)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

table=dv/mutants/mutants.tsv
work=${MUTANT_BUILD:-build/mutants}
tests=${MUTANT_TESTS:-}
limit=${MUTANT_SECONDS:-900}
mkdir -p "$work"

ids=("$@")
if [ ${#ids[@]} -eq 0 ]; then
  mapfile -t ids < <(awk -F'\t' -v tests=" $tests " 'NR > 1 && index(tests, " " $7 " ") { print $1 }' "$table")
fi

killed=0
survived=0
broken=0
proved=0
waived=0
known_survived=0
known=" ${MUTANT_KNOWN:-} "
for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ file line class old new test <<<"$row"
  test=${MUTANT_FORCE_TEST:-$test}

  # at most two rows are waived, each with its reason in the test column
  if [[ "$test" == waived:* ]]; then
    echo "mutant $id: waived, ${test#waived: } ($class, $file:$line)"
    waived=$((waived + 1))
    continue
  fi

  if [ "$test" = equiv ]; then
    if MUTANT_BUILD="$work" bash dv/mutants/equiv.sh "$id" >"$work/e$id.log" 2>&1; then
      echo "mutant $id: equivalent, $(tail -n 1 "$work/e$id.log" | sed 's/^equiv [0-9]*: //') ($class, $file:$line)"
      proved=$((proved + 1))
    else
      if [[ "$known" == *" $id "* ]]; then
        echo "mutant $id: survived, listed as a known issue, not proved equivalent ($class, $file:$line)"
        known_survived=$((known_survived + 1))
      else
        echo "mutant $id: SURVIVED, not proved equivalent ($class, $file:$line)"
        survived=$((survived + 1))
      fi
    fi
    continue
  fi

  copy="$work/m$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"

  # a line that moved is followed while its text stays unique in the file
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    moved=$(OLD="$old" perl -ne 'print "$.\n" if $_ eq "$ENV{OLD}\n"' "$copy/$file")
    if [ "$(echo "$moved" | grep -c .)" -ne 1 ]; then
      echo "mutant $id: line gone ($file:$line)"
      broken=$((broken + 1))
      continue
    fi
    line=$moved
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$copy/$file"

  log="$copy/mutant.log"
  if ! (cd "$copy" && timeout "$limit" verilator --lint-only -Wno-fatal -f rtl/fme_large.f -f rtl/fme_macros.f \
    -f rtl/checkers/fme_checkers.f --top-module fme_top_large) >"$log.build" 2>&1; then
    echo "mutant $id: does not build ($file:$line)"
    broken=$((broken + 1))
    continue
  fi

  case "$test" in
    top) target=(make -C dv mutant-top) ;;
    unit-*) target=(dv/scripts/run_unit.sh "dv/unit/${test#unit-}") ;;
  esac
  (cd "$copy" && timeout "$limit" "${target[@]}") >"$log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    echo "mutant $id: wall-clock time-out, not a kill ($file:$line)"
    survived=$((survived + 1))
  elif [ $status -ne 0 ]; then
    echo "mutant $id: killed by $test ($class, $file:$line)"
    killed=$((killed + 1))
  else
    if [[ "$known" == *" $id "* ]]; then
      echo "mutant $id: survived $test, listed as a known issue ($class, $file:$line)"
      known_survived=$((known_survived + 1))
    else
      echo "mutant $id: SURVIVED $test ($class, $file:$line)"
      survived=$((survived + 1))
    fi
  fi
done
echo "mutants: $killed killed, $proved proved equivalent, $waived waived, $known_survived known survivors, $survived survived, $broken not built"
echo "$((killed + proved)) passed, $survived failed"
[ "$survived" -eq 0 ]
