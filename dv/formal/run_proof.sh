#!/usr/bin/env bash
# =============================================================================
# run_proof.sh : run one SymbiYosys proof and report its verdict
# =============================================================================

set -uo pipefail

job=$1
work=$2
timeout_s=$3
name=$(basename "$job" .sby)

mode=$(awk '/^\[options\]/ { on = 1; next } /^\[/ { on = 0 } on && $1 == "mode" { print $2 }' "$job")
depth=$(awk '/^\[options\]/ { on = 1; next } /^\[/ { on = 0 } on && $1 == "depth" { print $2 }' "$job")
case $mode in
  prove) kind="induction" ;;
  bmc) kind="bounded, depth $depth" ;;
  *)
    echo "FAIL  formal $name  (no mode in $job)"
    exit 1
    ;;
esac

mkdir -p "$work"
rm -rf "${work:?}/$name"
start=$(date +%s)
timeout "$timeout_s" sby -f "$job" -d "$work/$name" > "$work/$name.log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

# Only a PASS in the run's own status file passes; a time-out, an error or an
# undecided proof fails
verdict=$(cat "$work/$name/status" 2> /dev/null | awk '{ print $1 }')
if ((status == 124)); then
  verdict="TIME-OUT"
elif [[ -z $verdict ]]; then
  verdict="ERROR"
fi

if [[ $verdict == PASS && $status -eq 0 ]]; then
  printf 'PASS  formal %-20s %-22s %5d s\n' "$name" "$kind" "$seconds"
  exit 0
fi
grep -E 'failed assertion|ERROR|Error' "$work/$name.log" | head -5
printf 'FAIL  formal %-20s %-22s %5d s  %s (%s)\n' "$name" "$kind" "$seconds" "$verdict" "$work/$name.log"
exit 1
