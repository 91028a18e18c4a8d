#!/usr/bin/env bash
# usage: dv/scripts/coverage.sh [BUILD_FOLDER], from the repository root
# Builds every testbench with Verilator's line and branch counters, runs it, merges
# the counts and writes BUILD_FOLDER/report.txt. A step that fails to build, run or
# pass fails the script, and so does a figure under the target or a cover point of
# the test plan that no run hit and that the plan does not list as a known gap.
set -u

out=${1:-build/coverage}
slots=${COVERAGE_JOBS:-$(nproc)}
threads=${COVERAGE_THREADS:-2}
builds_max=${COVERAGE_BUILDS:-3}
verilator=${VERILATOR:-verilator}
verilator_coverage=${VERILATOR_COVERAGE:-verilator_coverage}
limit=${COVERAGE_LIMIT:-1800}

[ "$threads" -le "$slots" ] || threads=$slots

mkdir -p "$out"
find "$out" -name '*.dat' -delete
rm -rf "$out/steps"
mkdir -p "$out/steps"
steps="$out/steps.txt"
: > "$steps"

# step bodies, each run in the background with its own note and status file
# NOTE_FILE and STATUS_FILE are set by the scheduler for every step.
note() {
  echo "$1" | tee -a "$NOTE_FILE"
}

pass() {
  note "$1"
  echo ok > "$STATUS_FILE"
}

fail() {
  note "$1"
  echo fail > "$STATUS_FILE"
}

# build NAME THREADS TOP OPTIONS...
build() {
  local name=$1 jobs=$2 top=$3
  shift 3
  local dir=$out/$name
  local start=$SECONDS
  mkdir -p "$dir"
  rm -f "$dir/obj/V$top"
  echo "coverage: build $name"
  if timeout "$limit" "$verilator" --binary --timing --assert -Wno-fatal -j "$jobs" \
       --coverage-line --coverage-user --x-initial unique \
       --output-split 20000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
       --Mdir "$dir/obj" --top-module "$top" "$@" >"$dir/build.log" 2>&1; then
    pass "built $name in $((SECONDS - start)) s"
  else
    fail "FAIL build $name, see $dir/build.log"
  fi
}

# one run of a built testbench, passing only on its own pass line
# A run listed in COVERAGE_KNOWN_FAILING that fails is reported without failing the target.
# run NAME LABEL TOP PASS_PATTERN PLUSARGS...
run() {
  local name=$1 label=$2 top=$3 pattern=$4
  shift 4
  local dir=$out/$name
  local binary=$dir/obj/V$top
  local start=$SECONDS
  rm -f "$dir/$label.dat"
  if [ ! -x "$binary" ]; then
    fail "FAIL run $name/$label, no executable"
    return
  fi
  echo "coverage: run $name/$label"
  if timeout "$limit" "$binary" +verilator+coverage+file+"$dir/$label.dat" "$@" \
       >"$dir/$label.log" 2>&1 && grep -qE "$pattern" "$dir/$label.log" && [ -s "$dir/$label.dat" ]; then
    pass "ran $name/$label in $((SECONDS - start)) s"
  elif [[ " ${known_failing} " == *" $name/$label "* ]]; then
    note "FAIL run $name/$label, see $dir/$label.log"
    note "known issue, $name/$label failed as listed"
    echo ok > "$STATUS_FILE"
  else
    fail "FAIL run $name/$label, see $dir/$label.log"
  fi
}

# generate CASE
generate() {
  local case_name=$1
  local start=$SECONDS
  echo "coverage: generate $case_name"
  rm -rf "$out/cases/$case_name"
  if python3 dv/model/gen_case.py "dv/tests/cases/$case_name.json" --out "$out/cases/$case_name" \
       >"$out/generate-$case_name.log" 2>&1; then
    pass "generated $case_name in $((SECONDS - start)) s"
  else
    fail "FAIL generate $case_name, see $out/generate-$case_name.log"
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
        lines = open(path).read().splitlines()
        words = [word for line in lines if not line.lstrip().startswith("//") for word in line.split()]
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

# step table: kind, weight, the steps it waits for, and the command
# Steps start in table order once their inputs are ready. A step that does not fit in the
# free slots holds back the steps behind it, so a build is never starved by runs.
step_count=0
declare -a step_kind step_weight step_needs step_command step_name
declare -A step_of

add() {
  local kind=$1 name=$2 weight=$3 needs=$4
  shift 4
  step_kind[step_count]=$kind
  step_name[step_count]=$name
  step_weight[step_count]=$weight
  step_needs[step_count]=$needs
  step_command[step_count]=$(printf '%q ' "$@")
  step_of[$name]=$step_count
  step_count=$((step_count + 1))
}

# add_build NAME TOP OPTIONS..., with BUILD_THREADS threads when set
add_build() {
  local jobs=${BUILD_THREADS:-$threads}
  local name=$1
  shift
  add build "build:$name" "$jobs" "" build "$name" "$jobs" "$@"
}

# add_run NAME LABEL TOP PASS_PATTERN [case:CASE] PLUSARGS...
add_run() {
  local needs="build:$1"
  if [[ "${5:-}" == case:* ]]; then
    needs="$needs generate:${5#case:}"
    set -- "$1" "$2" "$3" "$4" "${@:6}"
  fi
  add run "run:$1/$2" 1 "$needs" run "$@"
}

# top-level testbench at both builds, each run as case:plusarg:plusarg
# Every case of make test and every same-cycle case runs with its options from dv/Makefile,
# so a case added there is counted here too. The interrupt and stall runs follow.
make_cases() {
  printf 'coverage-cases:\n\t@$(foreach case,$(CASES) $(TIMING_CASES),echo "$(case) $(CASE_ARGS_$(case))";)\n' |
    make -s --no-print-directory -C dv -f Makefile -f - coverage-cases
}
if [ -n "${COVERAGE_TOP_RUNS:-}" ]; then
  top_runs=$COVERAGE_TOP_RUNS
else
  if ! case_lines=$(make_cases) || [ -z "$case_lines" ]; then
    echo "coverage: FAIL, the case list of dv/Makefile cannot be read"
    exit 1
  fi
  top_runs=$(while read -r case_name options; do
      printf '%s' "$case_name"
      for option in $options; do printf ':%s' "$option"; done
      echo
    done <<<"$case_lines")
  top_runs="$top_runs quick_testsrc:+irq:+notify_ready=30 quick_testsrc:+notify_stall=1000"
fi
# runs that fail in this build for a listed known issue, as top_<build>/<label>
known_failing=${COVERAGE_KNOWN_FAILING:-}
top_cases=$(for entry in $top_runs; do echo "${entry%%:*}"; done | sort -u)

# The analysis build compiles one group of C++ files a thread, some 120 MB in all, so it
# goes first with twice the threads. The top-level builds and their runs follow.
flat_list analysis dv/unit/analysis/fme_analysis_rtl.f dv/unit/analysis/fme_analysis_tb.f
BUILD_THREADS=$((2 * threads > slots ? slots : 2 * threads)) \
  add_build analysis fme_analysis_tb -f "$out/analysis/files.f"

# The memory model's tasks read testbench variables, which Verilator refuses as IMPURE
# unless that check is turned off.
add_build top_large tb_fme -f rtl/fme_large.f -f rtl/fme_macros.f -f rtl/checkers/fme_checkers.f -f dv/tb/tb.f \
  -Wno-IMPURE
add_build top_small tb_fme -f rtl/fme_small.f -f rtl/fme_macros.f -f rtl/checkers/fme_checkers.f -f dv/tb/tb.f \
  -Wno-IMPURE +define+FME_SMALL

# The regs run holds the epoch wrap, some 4 million cycles, so its build and run go ahead
# of the top-level runs to keep it off the end of the schedule.
flat_list regs dv/unit/regs/regs.f
add_build regs tb_regs -f "$out/regs/files.f" dv/unit/regs/regs_dpi.c -CFLAGS "-I$PWD/include"
add_run regs seed5 tb_regs '^PASS$' +verilator+seed+5 +epoch_wrap
for case_name in $top_cases; do
  add generate "generate:$case_name" 1 "" generate "$case_name"
done

# the other unit builds, longest first
# The window testbench keeps its setup tasks out of line, and they read its variables.
add_build decision fme_decision_tb -f dv/unit/decision/fme_decision_tb.f
if [ -f dv/unit/window/tb_fme_window.f ]; then
  add_build window tb_fme_window -f dv/unit/window/tb_fme_window.f -Wno-IMPURE
fi
if [ -f dv/unit/motion/tb_fme_motion.f ]; then
  add_build motion tb_fme_motion -f dv/unit/motion/tb_fme_motion.f -GENGINES=4 --unroll-count 4
fi
for top in tb_fme_axi_manager tb_fme_source_fetch tb_fme_record_writer; do
  add_build "datapath_$top" "$top" -f dv/unit/datapath/datapath.f "dv/unit/datapath/$top.sv"
done

# cases that run at the large build alone
large_only=$(printf 'coverage-large:\n\t@echo $(LARGE_CASES)\n' |
  make -s --no-print-directory -C dv -f Makefile -f - coverage-large)

for build_name in large small; do
  for entry in $top_runs; do
    case_name=${entry%%:*}
    if [ "$build_name" = small ] && [[ " $large_only " == *" $case_name "* ]]; then
      continue
    fi
    plusargs=()
    [ "$entry" = "$case_name" ] || IFS=: read -r -a plusargs <<<"${entry#*:}"
    label=$(echo "$entry" | tr -c 'A-Za-z0-9_\n' _)
    add_run "top_$build_name" "$label" tb_fme '^[1-9][0-9]* passed, 0 failed$' "case:$case_name" \
      +case="$out/cases/$case_name" +seed=1 "${plusargs[@]}"
  done
done

if [ -f dv/unit/motion/tb_fme_motion.f ]; then
  add_run motion engines4 tb_fme_motion '^PASS'
fi
if [ -f dv/unit/window/tb_fme_window.f ]; then
  add_run window mixed_small tb_fme_window '^PASS' +verilator+seed+1 +ctu_cycles=200
  add_run window mixed_errors tb_fme_window '^PASS' +verilator+seed+3 +ctu_cycles=300 +err_percent=20
  add_run window mixed_dependency tb_fme_window '^PASS' +verilator+seed+4 +ctu_cycles=200 +ack_delay=5000
fi
for seed in 1 2; do
  add_run decision "seed$seed" fme_decision_tb '^PASS' +verilator+seed+$seed +pictures=12
  add_run analysis "seed$seed" fme_analysis_tb '^PASS' +verilator+seed+$seed +seed=$seed
  for top in tb_fme_axi_manager tb_fme_source_fetch tb_fme_record_writer; do
    add_run "datapath_$top" "seed$seed" "$top" "^$top: PASS" +verilator+seed+$seed
  done
done

# scheduler
declare -a step_state
declare -A pid_step
used=0
builds_running=0
remaining=$step_count
for ((index = 0; index < step_count; index++)); do step_state[index]=waiting; done

ready() {
  local need
  for need in ${step_needs[$1]}; do
    [ "${step_state[${step_of[$need]}]}" = finished ] || return 1
  done
}

launch() {
  local index=$1
  local id
  id=$(printf '%03d' "$index")
  step_state[index]=running
  used=$((used + step_weight[index]))
  [ "${step_kind[index]}" != build ] || builds_running=$((builds_running + 1))
  (
    NOTE_FILE="$out/steps/$id.txt"
    STATUS_FILE="$out/steps/$id.status"
    echo fail > "$STATUS_FILE"
    eval "${step_command[index]}"
  ) &
  pid_step[$!]=$index
}

reap() {
  local pid index
  wait -n -p pid
  index=${pid_step[$pid]}
  unset "pid_step[$pid]"
  step_state[index]=finished
  used=$((used - step_weight[index]))
  [ "${step_kind[index]}" != build ] || builds_running=$((builds_running - 1))
  remaining=$((remaining - 1))
}

start=$SECONDS
while [ "$remaining" -gt 0 ]; do
  for ((index = 0; index < step_count; index++)); do
    [ "${step_state[index]}" = waiting ] && ready "$index" || continue
    if [ "${step_kind[index]}" = build ] && [ "$builds_running" -ge "$builds_max" ]; then
      continue
    fi
    if [ "$used" -gt 0 ] && [ $((used + step_weight[index])) -gt "$slots" ]; then
      break
    fi
    launch "$index"
  done
  reap
done

failed=0
for ((index = 0; index < step_count; index++)); do
  id=$(printf '%03d' "$index")
  cat "$out/steps/$id.txt" >> "$steps" 2>/dev/null || echo "FAIL ${step_name[index]}, no result" >> "$steps"
  [ "$(cat "$out/steps/$id.status" 2>/dev/null)" = ok ] || failed=1
done
echo "steps took $((SECONDS - start)) s in $slots slots" | tee -a "$steps"

# merge and report
data=$(find "$out" -name '*.dat' ! -name merged.dat ! -name 'points_*.dat' | sort)
if [ -z "$data" ]; then
  echo "FAIL merge, no coverage data" | tee -a "$steps"
  exit 1
fi
# shellcheck disable=SC2086
"$verilator_coverage" --write "$out/merged.dat" $data >"$out/merge.log" 2>&1 &
merge_pid=$!

# cover points of each build, from its own top-level runs
points=()
point_pids=()
for build_name in large small; do
  build_data=$(find "$out/top_$build_name" -name '*.dat' 2>/dev/null | sort)
  if [ -n "$build_data" ]; then
    # shellcheck disable=SC2086
    "$verilator_coverage" --write "$out/points_$build_name.dat" $build_data >"$out/merge-$build_name.log" 2>&1 &
    point_pids+=("$build_name:$!")
  else
    echo "FAIL merge of the $build_name top-level runs, no coverage data" | tee -a "$steps"
    failed=1
  fi
done

if ! wait "$merge_pid"; then
  echo "FAIL merge, see $out/merge.log" | tee -a "$steps"
  exit 1
fi
"$verilator_coverage" --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" \
  >"$out/annotate.log" 2>&1 &
annotate_pid=$!
for entry in "${point_pids[@]}"; do
  build_name=${entry%%:*}
  if wait "${entry#*:}"; then
    points+=("$build_name=$out/points_$build_name.dat")
  else
    echo "FAIL merge of the $build_name top-level runs, see $out/merge-$build_name.log" | tee -a "$steps"
    failed=1
  fi
done
wait "$annotate_pid" || { echo "FAIL annotate, see $out/annotate.log" | tee -a "$steps"; failed=1; }

python3 dv/scripts/coverage_report.py "$out/merged.dat" "$steps" doc/test_plan.rst "${points[@]}" \
  >"$out/report.txt"
status=$?
cat "$out/report.txt"
if [ $status -ne 0 ]; then
  echo "coverage: FAIL, see $out/report.txt"
  failed=1
fi
exit $failed
