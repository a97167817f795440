#!/usr/bin/env bash
# =============================================================================
# planted.sh : check that each proof fails on its deliberate test bug
# =============================================================================

set -uo pipefail

table=$1
work=$2
limit=$3
only=${4:-}
root=$(pwd)
missed=0

mkdir -p "$work"
work=$(cd "$work" && pwd)

while IFS=$'\t' read -r id proof file line old new job task; do
  [[ -z $id || $id == \#* ]] && continue
  [[ -n $only && $proof != "$only" ]] && continue
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" -cf - rtl dv/formal | tar -C "$copy" -xf -

  # The old text is looked up nearest to the recorded line, as for mutants
  at=$(awk -v text="$old" -v want="$line" '
    { body = $0; sub(/^ +/, "", body) }
    body == text { gap = NR > want ? NR - want : want - NR; if (best == "" || gap < best) { best = gap; at = NR } }
    END { if (at != "") print at }' "$copy/$file")
  if [[ -z $at ]]; then
    printf 'FAIL  planted %-18s %-12s line gone from %s\n' "$id" "$proof" "$file"
    missed=$((missed + 1))
    continue
  fi
  awk -v n="$at" -v text="$new" 'NR == n { match($0, /^ */); print substr($0, 1, RLENGTH) text; next } { print }' \
    "$copy/$file" > "$copy/$file.planted" && mv "$copy/$file.planted" "$copy/$file"

  # Caught means a failed assertion, never an error or a time-out
  (cd "$copy" && dv/formal/prove.sh "$job" "$task" "$copy/build" "$limit" "$id") > "$copy.out" 2>&1
  if grep -q "failed assertion" "$copy/build"/*.log 2> /dev/null && grep -q "^FAIL" "$copy.out"; then
    printf 'PASS  planted %-18s %-12s caught (%s)\n' "$id" "$proof" \
      "$(grep -m 1 -o 'failed assertion [^ ]*' "$copy/build"/*.log | sed 's/.*\.//')"
  else
    printf 'FAIL  planted %-18s %-12s not caught (%s)\n' "$id" "$proof" "$copy.out"
    missed=$((missed + 1))
  fi
done < "$table"

exit $((missed > 0))
