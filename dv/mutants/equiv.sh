#!/usr/bin/env bash
# Proves one mutant of mutants.tsv equivalent to the original RTL. Yosys builds a
# miter of the two flattened modules, with every flop starting at zero in both, and
# ABC's dprove shows that its one output never rises, for input sequences of any
# length, resets included. Exits 0 only on ABC's verdict of equivalence (or of an
# unsatisfiable miter, once Yosys has left no flops); any other verdict or a time-out
# is no pass.
# A row with a miter of its own, formal/mutants/mutant_ID.sby, is proved by that
# miter instead.
# Usage: equiv.sh ID [PARAMETER=VALUE ...]   (parameters of the mutated module)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

table=dv/mutants/mutants.tsv
work=${MUTANT_BUILD:-build/mutants}
limit=${EQUIV_SECONDS:-900}
id=${1:?usage: equiv.sh ID [PARAMETER=VALUE ...]}
shift
params=$(for param in "$@"; do printf -- '-G %s ' "$param"; done)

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

# A row with its own miter in formal/mutants compares the drawn and mutated
# expression alone, at the widths of the design, in SymbiYosys.
if [ -f "formal/mutants/mutant_$id.sby" ]; then
  start=$(date +%s)
  (cd formal/mutants && timeout "$limit" sby -f -d "$copy/sby" "mutant_$id.sby") >"$copy/equiv.log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  if [ $status -ne 0 ] || [ "$(cut -d ' ' -f 1 "$copy/sby/status" 2>/dev/null)" != PASS ]; then
    echo "equiv $id: miter not proved in ${seconds} s, exit $status ($copy/equiv.log)"
    exit 1
  fi
  echo "equiv $id: expression miter proved by SymbiYosys in ${seconds} s"
  exit 0
fi

# top is the mutated module, with its default parameters
top=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$file" | head -n 1)
sources=$(grep -h -v -e '^[[:space:]]*$' -e '^//' -e '/fme_top' rtl/fme_large.f rtl/fme_macros.f)
gold=$(for source in $sources; do printf '%s ' "$root/$source"; done)
gate=$(for source in $sources; do printf '%s ' "$copy/gate/$source"; done)
sed -e "s|@TOP@|$top|g" -e "s|@GOLD@|$gold|" -e "s|@GATE@|$gate|" -e "s|@PARAMS@|$params|" \
  formal/mutants/mutant.ys.in >"$copy/mutant.ys"

start=$(date +%s)
(cd "$copy" && timeout "$limit" yosys -q -l miter.log mutant.ys &&
  timeout "$limit" yosys-abc -c "read_aiger miter.aig; print_stats; dprove") >"$copy/equiv.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
grep -E 'i/o =|Networks are|SATISFIABLE|asserted|ERROR' "$copy/equiv.log" | sed 's/\x1b\[[0-9;]*m//g'
if [ $status -eq 124 ]; then
  echo "equiv $id: time-out after ${seconds} s, not proved ($top)"
  exit 1
fi
verdict=$(grep -E -c '^Networks are equivalent|^UNSATISFIABLE' "$copy/equiv.log")
if [ $status -ne 0 ] || [ "$verdict" -ne 1 ] ||
   grep -q -E 'not equivalent|asserted|^SATISFIABLE|UNDECIDED|ERROR' "$copy/equiv.log"; then
  echo "equiv $id: not proved in ${seconds} s, exit $status ($top, $copy/equiv.log)"
  exit 1
fi
echo "equiv $id: proved by dprove in ${seconds} s ($top${params:+, $params})"
