#!/usr/bin/env bash
# =============================================================================
# run_planted.sh : apply each planted bug to a copy and run its proof
# =============================================================================

set -uo pipefail

table=$1
work=$2
timeout_s=$3
root=$(pwd)
jobs=${FORMAL_JOBS:-2}

mkdir -p "$work"
rm -f "$work"/*.result

# run_one ROW: copy, plant, prove; the proof must end in a counterexample
run_one() {
  IFS=$'\t' read -r id proof file line old new <<< "$1"
  local copy=$work/$id
  local current indent verdict

  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" -cf - rtl dv/formal | tar -C "$copy" -xf -

  current=$(sed -n "${line}p" "$copy/$file" 2> /dev/null)
  indent=${current%%[! ]*}
  if [[ ${current#"$indent"} != "$old" ]]; then
    verdict="GONE"
  else
    awk -v n="$line" -v text="$indent$new" 'NR == n { print text; next } { print }' \
      "$copy/$file" > "$copy/$file.planted" && mv "$copy/$file.planted" "$copy/$file"
    (cd "$copy" && dv/formal/run_proof.sh "dv/formal/$proof.sby" build "$timeout_s" > proof.log 2>&1)
    case $(awk '{ print $1 }' "$copy/build/$proof/status" 2> /dev/null) in
      FAIL) verdict="CAUGHT" ;;
      PASS) verdict="MISSED" ;;
      *) verdict="NO-VERDICT" ;;
    esac
  fi

  printf '%s\t%s\n' "$id" "$verdict" > "$work/$id.result"
  printf '%-4s %-11s %-18s %s:%s\n' "$id" "$verdict" "$proof" "$file" "$line"
  return 0
}
export -f run_one
export root work timeout_s

rows=$(awk -F'\t' '$1 ~ /^[0-9]+$/' "$table")
if [[ -z $rows ]]; then
  echo "no planted bugs in $table"
  exit 1
fi
printf '%s\n' "$rows" | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

caught=$(cat "$work"/*.result | awk -F'\t' '$2 == "CAUGHT"' | wc -l)
total=$(printf '%s\n' "$rows" | wc -l)
echo "planted bugs: $caught of $total caught"
((caught == total))
