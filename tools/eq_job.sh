#!/usr/bin/env bash
# usage: eq_job.sh TOP REFERENCE NETLIST STAGES LIBERTY... > job.yaml
# Paths are relative to the folder the check runs in, and every input lies one
# folder below it, because the checker refuses inputs in its working folder.
# EQ_GOLDEN_X=dont_care lets an x of the reference stand for any value.
set -eu
top=$1
reference=$2
netlist=$3
stages=$4
shift 4
libraries=$(printf "'%s', " "$@")
cat <<JOB
input_paths:
  - ['${reference}', '${reference}.boxes']
  - ['${netlist}', '${reference}.boxes']
verilog_design1_top: '${top}'
verilog_design2_top: '${top}'
liberty_files: [${libraries%, }]
mode: replace
golden_x: ${EQ_GOLDEN_X:-free}
coarse_cells: true
clock: ['clk']
hints: ['${stages}']
budget_wall_s: ${EQ_BUDGET_S:-1800}
JOB
