#!/usr/bin/env bash
# =============================================================================
# pnr_check.sh : sign-off figures of the laid-out units
# =============================================================================

set -uo pipefail

mode=$1
shift

columns="%-11s %9s %8s %8s %8s %8s %5s %5s %5s %10s  %s\n"

header() {
  printf "$columns" unit cells "WC setup" "WC hold" "BC setup" "BC hold" drc ant open eqcheck verdict
}

# passed ROW: a row file of one line whose verdict is PASS
passed() {
  [[ -f $1 && $(wc -l < "$1") -eq 1 ]] && grep -q " PASS$" "$1"
}

# figure NAME: one value of figures.txt, or "missing"
figure() {
  awk -v name="$1" '$1 == name { print $2; found = 1 } END { if (!found) print "missing" }' "$folder/figures.txt"
}

case $mode in

  # =============================================================================
  # A unit that stopped before its layout ended
  # =============================================================================
  stop)
    folder=$1
    unit=$(basename "$folder")
    printf "$columns" "$unit" - - - - - - - - - "FAIL ($2)" > "$folder/row.txt"
    cat "$folder/row.txt"
    exit 1
    ;;

  # =============================================================================
  # Figures of a finished layout
  # =============================================================================
  unit)
    folder=$1
    nickname=$2
    logs=$folder/logs/asap7/$nickname/base
    results=$folder/results/asap7/$nickname/base
    variables=$folder/objects/asap7/$nickname/base/vars.sh
    : > "$folder/figures.txt"

    for file in "$logs/5_2_route.json" "$logs/6_report.json" "$variables" \
      "$results/6_final.v" "$results/6_final.sdc" "$results/6_final.spef" "$results/6_final.def"; do
      [[ -f $file ]] || { echo "missing $file"; exit 1; }
    done

    # Cells, router DRC, antennas and the flow's own worst slack over both corners
    python3 - "$logs/5_2_route.json" "$logs/6_report.json" >> "$folder/figures.txt" << 'PY' || exit 1
import json, sys
route = json.load(open(sys.argv[1]))
finish = json.load(open(sys.argv[2]))
for name, source, key in (
    ("cells", finish, "finish__design__instance__count__stdcell"),
    ("flow_setup", finish, "finish__timing__setup__ws"),
    ("flow_hold", finish, "finish__timing__hold__ws"),
    ("drc", route, "detailedroute__route__drc_errors"),
    ("antenna", route, "detailedroute__antenna__violating__nets"),
):
    if key not in source:
        sys.exit(f"missing metric {key}")
    print(name, source[key])
PY

    # Setup and hold at both corners, by the open timer on the flow's extraction
    source "$variables"
    FINAL_NETLIST=$results/6_final.v FINAL_SDC=$results/6_final.sdc FINAL_SPEF=$results/6_final.spef \
      sta -no_init -exit "$(dirname "$0")/../syn/corner_timing.tcl" > "$folder/timing.log" 2>&1 \
      || echo "timer failed, exit $? ($folder/timing.log)"
    awk '$1 == "corner" { print $2 "_" $3, $4 } $1 == "check" { print $2, $3 }' \
      "$folder/timing.log" >> "$folder/figures.txt"

    # Opens in the routed wiring
    script=$folder/check_wiring.tcl
    {
      echo "read_lef $PLATFORM_DIR/lef/asap7_tech_1x_201209.lef"
      echo "read_lef $PLATFORM_DIR/lef/asap7sc7p5t_28_R_1x_220121a.lef"
      for lef in ${ADDITIONAL_LEFS:-}; do echo "read_lef $lef"; done
      echo "read_def $results/6_final.def"
      echo 'puts "wiring faults [check_wiring]"'
    } > "$script"
    laypnr -exit "$script" > "$folder/check_wiring.log" 2>&1 \
      || echo "wiring check failed, exit $? ($folder/check_wiring.log)"
    awk '/^wiring faults/ { print "open", $3 }' "$folder/check_wiring.log" >> "$folder/figures.txt"
    ;;

  # =============================================================================
  # Row of a unit, from its figures and its equivalence result
  # =============================================================================
  row)
    folder=$1
    unit=$2
    [[ -f $folder/figures.txt ]] || : > "$folder/figures.txt"
    equivalence=$(cat "$folder/eq/result" 2> /dev/null || echo missing)
    faults=()

    # A slack that rounds to -0.0 is still negative
    for name in WC_setup WC_hold BC_setup BC_hold flow_setup flow_hold; do
      value=$(figure $name)
      [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { faults+=("$name $value"); continue; }
      [[ $value == -* ]] && faults+=("$name")
    done
    for name in drc antenna open undelayed constraint_warnings unannotated; do
      value=$(figure $name)
      [[ $value == 0 ]] || faults+=("$name $value")
    done
    [[ $(figure cells) =~ ^[0-9]+$ ]] || faults+=("cells")
    [[ $equivalence == pass ]] || faults+=("eqcheck $equivalence")

    # Blocks placed as macros, each with a row of its own
    blocks=$(sed -n 's/^export SYNTH_BLACKBOXES="\(.*\)"$/\1/p' "$folder"/objects/asap7/*/base/vars.sh 2> /dev/null)
    for block in $blocks; do
      passed "$folder/../$block/row.txt" || { faults+=("block $block"); continue; }
      sources=$(sed -n 's/^export VERILOG_FILES="\(.*\)"$/\1/p' "$folder/../$block"/objects/asap7/*/base/vars.sh 2> /dev/null)
      [[ -n $sources && -z $(find $sources -newer "$folder/../$block/row.txt" 2> /dev/null) ]] \
        || faults+=("block $block older than its sources")
    done

    verdict=PASS
    ((${#faults[@]} == 0)) || verdict="FAIL ($(IFS=,; echo "${faults[*]}"))"
    printf "$columns" "$unit" "$(figure cells)" "$(figure WC_setup)" "$(figure WC_hold)" \
      "$(figure BC_setup)" "$(figure BC_hold)" "$(figure drc)" "$(figure antenna)" \
      "$(figure open)" "$equivalence" "$verdict" > "$folder/row.txt"
    header
    cat "$folder/row.txt"
    [[ $verdict == PASS ]]
    ;;

  # =============================================================================
  # Table of every unit
  # =============================================================================
  table)
    root=$1
    shift
    failed=0
    header
    for unit in "$@"; do
      if [[ -f $root/$unit/row.txt ]]; then
        cat "$root/$unit/row.txt"
      else
        printf "$columns" "$unit" - - - - - - - - - "FAIL (no result)"
      fi
      passed "$root/$unit/row.txt" || failed=$((failed + 1))
    done
    if (($# == 0)); then
      echo "FAIL  pnr $(basename "$root"): no unit named"
      exit 1
    fi
    if ((failed)); then
      echo "FAIL  pnr $(basename "$root"): $failed of $# units"
      exit 1
    fi
    echo "PASS  pnr $(basename "$root"): $# units"
    ;;

  *)
    echo "unknown mode $mode"
    exit 1
    ;;
esac
