#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh : sign-off checks on a finished layout
# =============================================================================

set -uo pipefail

work=$1
nickname=$2
logs=$work/logs/asap7/$nickname/base
results=$work/results/asap7/$nickname/base
platform=$FLOW_HOME/platforms/asap7

for file in "$logs/5_2_route.json" "$logs/6_report.json" "$results/6_final.def"; do
  [[ -f $file ]] || { echo "missing $file"; exit 1; }
done

# Router DRC, antennas and slack over both corners, from the flow's metrics
python3 - "$logs/5_2_route.json" "$logs/6_report.json" << 'PY' || exit 1
import json, sys
route = json.load(open(sys.argv[1]))
finish = json.load(open(sys.argv[2]))
checks = [
    ("router DRC violations", route["detailedroute__route__drc_errors"], lambda v: v == 0),
    ("antenna violating nets", route["detailedroute__antenna__violating__nets"], lambda v: v == 0),
    ("setup worst slack (ps)", finish["finish__timing__setup__ws"], lambda v: v >= 0),
    ("hold worst slack (ps)", finish["finish__timing__hold__ws"], lambda v: v >= 0),
]
bad = 0
for name, value, good in checks:
    verdict = "ok" if good(value) else "FAILS"
    bad += verdict != "ok"
    print(f"{name:28s} {value:>12} {verdict}")
sys.exit(1 if bad else 0)
PY

# Opens in the routed wiring
script=$work/check_wiring.tcl
{
  echo "read_lef $platform/lef/asap7_tech_1x_201209.lef"
  echo "read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef"
  echo "read_lef $platform/lef/fakeram7_64x256.lef"
  echo "read_def $results/6_final.def"
  echo 'set faults [check_wiring]'
  echo 'puts "wiring faults $faults"'
  echo 'exit [expr {$faults != 0}]'
} > "$script"
laypnr -exit "$script" > "$work/check_wiring.log" 2>&1
status=$?
grep -E '^wiring faults' "$work/check_wiring.log" || { tail -20 "$work/check_wiring.log"; exit 1; }
exit $status
