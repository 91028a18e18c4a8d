#!/usr/bin/env bash
# Proves one mutant of mutants.tsv equivalent to the original RTL with eqy.
# Exits 0 only when eqy reports PASS; a failed, undecided or timed-out proof is no pass.
# Usage: equiv.sh ID
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

table=dv/mutants/mutants.tsv
work=${MUTANT_BUILD:-build/mutants}
limit=${EQUIV_SECONDS:-900}
id=${1:?usage: equiv.sh ID}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "equiv $id: no such row in $table"
  exit 1
fi
IFS=$'\t' read -r _ file line _ old new _ <<<"$row"

# mutated copy of the RTL
copy="$root/$work/e$id"
rm -rf "$copy"
mkdir -p "$copy/gate"
git ls-files -z rtl | xargs -0 cp --parents -t "$copy/gate"
if [ "$(sed -n "${line}p" "$copy/gate/$file")" != "$old" ]; then
  moved=$(OLD="$old" perl -ne 'print "$.\n" if $_ eq "$ENV{OLD}\n"' "$copy/gate/$file")
  if [ "$(echo "$moved" | grep -c .)" -ne 1 ]; then
    echo "equiv $id: line gone ($file:$line)"
    exit 1
  fi
  line=$moved
fi
OLD="$old" NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$copy/gate/$file"

# top is the mutated module, with its default parameters
top=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$file" | head -n 1)
sources=$(grep -v -e '^[[:space:]]*$' -e '/fme_top' rtl/fme_large.f)
gold=$(for source in $sources; do printf '%s ' "$root/$source"; done)
gate=$(for source in $sources; do printf '%s ' "$copy/gate/$source"; done)
sed -e "s|@TOP@|$top|g" -e "s|@GOLD@|$gold|" -e "s|@GATE@|$gate|" \
  formal/mutants/mutant.eqy.in >"$copy/mutant.eqy"

start=$(date +%s)
(cd "$copy" && timeout "$limit" eqy -f -j 1 mutant.eqy) >"$copy/eqy.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
grep -E 'Warning: Failed|Failed to prove|DONE \(' "$copy/eqy.log" | sed 's/^EQY *[0-9:]* //'
if [ $status -eq 124 ]; then
  echo "equiv $id: eqy time-out after ${seconds} s, not proved ($top)"
  exit 1
fi
if [ $status -ne 0 ] || ! grep -q 'DONE (PASS' "$copy/eqy.log"; then
  echo "equiv $id: not proved in ${seconds} s, eqy exit $status ($top, $copy/eqy.log)"
  exit 1
fi
echo "equiv $id: PASS in ${seconds} s ($top)"
