#!/usr/bin/env bash
# =============================================================================
# synth_summary.sh : worst path and layout estimate of a synthesis log
# =============================================================================

set -euo pipefail

log=$1

# The first path of report_checks is the worst. Depth counts the cells between
# the launching register or port and the endpoint.
awk '
  function bare(name) {
    sub(/,$/, "", name)
    sub(/\/[A-Z]+$/, "", name)
    sub(/\$_[A-Z0-9_]+$/, "", name)
    return name
  }

  /^Endpoint / && !seen { seen = 1; inside = 1; end = bare($2); next }
  inside && /^Startpoint / { start = bare($2); next }
  inside && / -> / && !/\/(CLK|CK|clk) -> / {
    for (i = 1; i < NF; i++) if ($(i + 1) == "->") { cell = $i; sub(/\/[^\/]*$/, "", cell) }
    if (!(cell in cells)) { cells[cell] = 1; depth++ }
  }
  inside && / slack \(/ { inside = 0 }

  END {
    if (!seen) { print "worst path: none timed"; exit 1 }
    printf "worst path %s -> %s, %d cells deep\n", start, end, depth
  }
' "$log"

# FLOW-040 gives the slack once buffers and wires of the layout are estimated
sed -n 's/.*\[FLOW-040\].* is \(met with\|missed by\) \([0-9.]*\) ps.*/layout estimate \1 \2 ps/p' "$log"
