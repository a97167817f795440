#!/usr/bin/env bash
# =============================================================================
# prove.sh : run one proof task and report its result
# =============================================================================

set -uo pipefail

job=$1
task=$2
work=$3
limit=$4
label=${5:-$(basename "$job" .sby) $task}

name=$(basename "$job" .sby)_$task
mkdir -p "$work"
log=$work/$name.log

# Bound of the task: the depth of a BMC, or induction for a full proof
mode=$(sed -n "s/^\($task: *\)\?mode  *\([a-z]*\).*/\2/p" "$job" | tail -1)
depth=$(sed -n "s/^\($task: *\)\?depth  *\([0-9]*\).*/\2/p" "$job" | tail -1)
if [[ $mode == prove ]]; then
  bound="induction"
else
  bound="depth ${depth:-?}"
fi

if ! command -v sby > /dev/null; then
  printf 'FAIL  formal %-28s %-10s  sby not found\n' "$label" "$bound"
  exit 1
fi

start=$(date +%s)
timeout "$limit" sby -f -d "$work/$name" "$job" "$task" > "$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

verdict=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$log" | tail -1)
if [[ $status -eq 124 ]]; then
  verdict="TIMEOUT"
fi
verdict=${verdict:-ERROR}

if [[ $verdict == PASS && $status -eq 0 ]]; then
  printf 'PASS  formal %-28s %-10s %5d s\n' "$label" "$bound" "$seconds"
  exit 0
fi
grep -m 5 "failed assertion\|summary: .*returned\|ERROR" "$log"
printf 'FAIL  formal %-28s %-10s %5d s  %s (%s)\n' "$label" "$bound" "$seconds" "$verdict" "$log"
exit 1
