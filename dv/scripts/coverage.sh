#!/usr/bin/env bash
# usage: dv/scripts/coverage.sh [BUILD_FOLDER], from the repository root
# Builds every testbench with Verilator's line and branch counters, runs it, merges
# the counts and writes BUILD_FOLDER/report.txt. A step that fails to build, run or
# pass fails the script, but a figure under the target does not.
set -u

out=${1:-build/coverage}
threads=${COVERAGE_THREADS:-2}
verilator=${VERILATOR:-verilator}
verilator_coverage=${VERILATOR_COVERAGE:-verilator_coverage}
limit=${COVERAGE_LIMIT:-1800}
case_name=${COVERAGE_CASE:-quick_testsrc}

mkdir -p "$out"
steps="$out/steps.txt"
: > "$steps"
failed=0

note() {
  echo "$1" | tee -a "$steps"
}

# build one testbench
# build NAME TOP OPTIONS...
build() {
  local name=$1 top=$2
  shift 2
  local dir=$out/$name
  mkdir -p "$dir"
  echo "coverage: build $name"
  if timeout "$limit" "$verilator" --binary --timing --assert -Wno-fatal -j "$threads" \
       --coverage-line --coverage-user --x-initial unique \
       --output-split 20000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
       --Mdir "$dir/obj" --top-module "$top" "$@" >"$dir/build.log" 2>&1; then
    note "built $name"
  else
    note "FAIL build $name, see $dir/build.log"
    failed=1
  fi
}

# one run of a built testbench, passing only on its own pass line
# run NAME RUN TOP PASS_PATTERN PLUSARGS...
run() {
  local name=$1 label=$2 top=$3 pattern=$4
  shift 4
  local dir=$out/$name
  local binary=$dir/obj/V$top
  if [ ! -x "$binary" ]; then
    note "FAIL run $name/$label, no executable"
    failed=1
    return
  fi
  echo "coverage: run $name/$label"
  if timeout "$limit" "$binary" +verilator+coverage+file+"$dir/$label.dat" "$@" \
       >"$dir/$label.log" 2>&1 && grep -qE "$pattern" "$dir/$label.log" && [ -s "$dir/$label.dat" ]; then
    note "ran $name/$label"
  else
    note "FAIL run $name/$label, see $dir/$label.log"
    failed=1
  fi
}

# unit testbenches, file lists and tops as in their own makefiles
# Some units name a checker file twice, through their own list and the common one, and
# Verilator stops on the second copy of its bind. Each list is flattened with every
# file kept once, and the packages that the common checker list needs go first.
flat_list() {
  local name=$1
  shift
  mkdir -p "$out/$name"
  python3 - "$@" >"$out/$name/files.f" <<'PYTHON'
import sys

seen = set()

def expand(paths):
    for path in paths:
        words = open(path).read().split()
        index = 0
        while index < len(words):
            word = words[index]
            index += 1
            if word == "-f":
                yield from expand([words[index]])
                index += 1
            elif word.startswith(("+", "-")):
                yield word
            elif word not in seen:
                seen.add(word)
                yield word

packages = ["rtl/fme_pkg.sv", "rtl/job/fme_job_pkg.sv", "rtl/window/fme_window_pkg.sv",
            "rtl/decision/fme_decision_pkg.sv"]
seen.update(packages)
for word in packages + list(expand(sys.argv[1:])):
    print(word)
PYTHON
}

flat_list regs dv/unit/regs/regs.f
build regs tb_regs -f "$out/regs/files.f" dv/unit/regs/regs_dpi.c -CFLAGS "-I$PWD/include"
run regs seed5 tb_regs '^PASS$' +verilator+seed+5

flat_list analysis dv/unit/analysis/fme_analysis_rtl.f dv/unit/analysis/fme_analysis_tb.f
build analysis fme_analysis_tb -f "$out/analysis/files.f"
for seed in 1 2; do
  run analysis "seed$seed" fme_analysis_tb '^PASS' +verilator+seed+$seed +seed=$seed
done

for top in tb_fme_axi_manager tb_fme_source_fetch tb_fme_record_writer; do
  build "datapath_$top" "$top" -f dv/unit/datapath/datapath.f "dv/unit/datapath/$top.sv"
  for seed in 1 2; do
    run "datapath_$top" "seed$seed" "$top" "^$top: PASS" +verilator+seed+$seed
  done
done

build decision fme_decision_tb -f dv/unit/decision/fme_decision_tb.f
for seed in 1 2; do
  run decision "seed$seed" fme_decision_tb '^PASS' +verilator+seed+$seed +pictures=12
done

if [ -f dv/unit/motion/tb_fme_motion.f ]; then
  build motion tb_fme_motion -f dv/unit/motion/tb_fme_motion.f -GENGINES=4 \
    --unroll-count 4
  run motion engines4 tb_fme_motion '^PASS'
fi

if [ -f dv/unit/window/tb_fme_window.f ]; then
  build window tb_fme_window -f dv/unit/window/tb_fme_window.f
  run window mixed_small tb_fme_window '^PASS' +verilator+seed+1 +ctu_cycles=200
  run window mixed_errors tb_fme_window '^PASS' +verilator+seed+3 +ctu_cycles=300 +err_percent=20
  run window mixed_dependency tb_fme_window '^PASS' +verilator+seed+4 +ctu_cycles=200 +ack_delay=5000
fi

# top-level testbench on one generated case
echo "coverage: generate $case_name"
if python3 dv/model/gen_case.py "dv/tests/cases/$case_name.json" --out "$out/cases/$case_name" \
     >"$out/generate.log" 2>&1; then
  note "generated $case_name"
else
  note "FAIL generate $case_name, see $out/generate.log"
  failed=1
fi
# The memory model's tasks read testbench variables, which Verilator refuses as IMPURE
# unless that check is turned off.
build top tb_fme -f rtl/fme_large.f -f rtl/checkers/fme_checkers.f -f dv/tb/tb.f -Wno-IMPURE
run top "$case_name" tb_fme '^[1-9][0-9]* passed, 0 failed$' +case="$out/cases/$case_name" +seed=1

# merge and report
data=$(find "$out" -name '*.dat' ! -name merged.dat | sort)
if [ -z "$data" ]; then
  note "FAIL merge, no coverage data"
  exit 1
fi
# shellcheck disable=SC2086
if ! "$verilator_coverage" --write "$out/merged.dat" $data >"$out/merge.log" 2>&1; then
  note "FAIL merge, see $out/merge.log"
  exit 1
fi
"$verilator_coverage" --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" \
  >"$out/annotate.log" 2>&1 || { note "FAIL annotate, see $out/annotate.log"; failed=1; }

if ! python3 dv/scripts/coverage_report.py "$out/merged.dat" "$steps" >"$out/report.txt"; then
  note "FAIL report"
  exit 1
fi
cat "$out/report.txt"
exit $failed
