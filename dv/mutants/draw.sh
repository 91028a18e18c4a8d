#!/usr/bin/env bash
# Draws one-line RTL faults into mutants.tsv. These are deliberate test bugs,
# applied only to copies of the tree by run.sh. Existing rows are kept and a
# new draw only adds rows.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
# usage: draw.sh [COUNT [SEED [control|data]]]
count=${1:-30}
seed=${2:-frostburg}

operators=(' == @ != ' ' != @ == ' ' && @ || ' ' || @ && ' ' + @ - ' ' - @ + ' \
  ' < @ <= ' ' > @ >= ' "1'b1@1'b0" "1'b0@1'b1" '!(@(')
control='valid|ready|state|count|done|start|last|full|empty|busy|limit|pending|grant|_en|enable'

seeded() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null; }

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
git ls-files 'rtl/*.sv' | grep -v -e '^rtl/checkers/' -e 'fme_pkg.sv' -e 'fme_top_' |
  while read -r file; do
    awk -v file="$file" '
      /^[[:space:]]*\/\// { next }
      /^[[:space:]]*(logic|localparam|parameter|input|output|typedef|import)/ { next }
      / == | != | && | \|\| | \+ | - | < | > |1.b1|1.b0|!\(/ { print file "\t" FNR }
    ' "$file"
  done >"$candidates"

[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' >"$table"
next_id=$(awk -F'\t' 'NR > 1 && $1 > max { max = $1 } END { print max + 1 }' "$table")

draw_class() {
  local class=$1 want=$2 pattern_flag=$3
  while IFS=$'\t' read -r file line; do
    text=$(sed -n "${line}p" "$file")
    if [ "$pattern_flag" = control ]; then
      echo "$text" | grep -Eq "$control" || continue
    else
      echo "$text" | grep -Eq "$control" && continue
    fi
    grep -qP "^\d+\t\Q$file\E\t$line\t" "$table" && continue
    for index in $(seq 0 $((${#operators[@]} - 1)) | shuf --random-source=<(seeded "$seed$file$line")); do
      old=${operators[$index]%%@*}
      new=${operators[$index]#*@}
      case "$text" in
        *"$old"*)
          mutated=${text/"$old"/"$new"}
          printf '%d\t%s\t%d\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$class" \
            "$text" "$mutated" "$(test_of "$file")" >>"$table"
          next_id=$((next_id + 1))
          want=$((want - 1))
          break
          ;;
      esac
    done
    [ "$want" -gt 0 ] || break
  done < <(shuf --random-source=<(seeded "$seed$class") "$candidates")
}

test_of() {
  case "$1" in
    rtl/motion/*) echo unit-motion ;;
    rtl/window/*) echo unit-window ;;
    rtl/analysis/*) echo unit-analysis ;;
    rtl/decision/*) echo unit-decision ;;
    rtl/job/*) echo unit-regs ;;
    rtl/axi/* | rtl/source/* | rtl/writer/*) echo unit-datapath ;;
    *) echo top ;;
  esac
}

only=${3:-}
case "$only" in
  control) draw_class control "$count" control ;;
  data) draw_class data "$count" data ;;
  *)
    draw_class control $((count / 2)) control
    draw_class data $((count - count / 2)) data
    ;;
esac
echo "mutants: $(($(wc -l <"$table") - 1)) rows in $table"
