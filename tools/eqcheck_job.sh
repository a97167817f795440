#!/usr/bin/env bash
# =============================================================================
# eqcheck_job.sh : job file of a routed unit's equivalence check
# =============================================================================

set -euo pipefail

folder=$1
top=$2
stages=$3
budget=$4
shift 4

# Hints stay below the check's folder with the netlists
rm -rf "$folder/in/stages"
cp -r "$stages" "$folder/in/stages"

boxes=in/ref.v.boxes
golden="['in/ref.v', '$boxes']"
candidate="['in/net.v', '$boxes']"
[[ -f $folder/$boxes ]] || { golden="['in/ref.v']"; candidate="['in/net.v']"; }

libraries=$(printf "'%s', " "$@")

cat << JOB
input_paths:
  - $golden
  - $candidate
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: report.json
budget_wall_s: $budget
threads: 3
JOB
