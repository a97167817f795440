#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each mutant to a copy and run its test
# =============================================================================

set -uo pipefail

table=$1
work=$2
variant=$3
timeout_s=$4
root=$(pwd)
jobs=${MUTANT_JOBS:-$(($(nproc) / 2 > 0 ? $(nproc) / 2 : 1))}
waivers=dv/mutants/waived.tsv

mkdir -p "$work"
rm -f "$work"/*.result

# prove_equivalent ID FILE COPY: a survivor with a proof job under
# dv/mutants/equiv/ is EQUIVALENT when the proof passes
prove_equivalent() {
  local id=$1 file=$2 copy=$3
  local job=dv/mutants/equiv/$id.eqy
  if [[ ! -f $job ]]; then
    echo "SURVIVED"
    return
  fi
  local dir=$work/$id.equiv
  rm -rf "$dir"
  mkdir -p "$dir"
  sed -e "s#@PACKAGE@#$root/rtl/pkg/dsc_pkg.sv#" \
    -e "s#@INTERFACES@#$(echo "$root"/rtl/if/*.sv)#" \
    -e "s#@GOLD@#$root/$file#" -e "s#@GATE@#$copy/$file#" "$job" > "$dir/job.eqy"
  if (cd "$dir" && timeout "$timeout_s" eqy -f job.eqy > eqy.log 2>&1); then
    echo "EQUIVALENT"
  else
    echo "SURVIVED"
  fi
}

# run_one ROW: copy, apply, build, test; writes one result line
run_one() {
  IFS=$'\t' read -r id unit file line old new test <<< "$1"
  local copy=$work/$id
  local log=$work/$id.log
  local verdict

  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git --exclude='./obj_*' -cf - . | tar -C "$copy" -xf -

  # The line must still hold the old text; a line that has moved is found by
  # its text, taking the match nearest to the recorded line
  local current indent found
  current=$(sed -n "${line}p" "$copy/$file" 2> /dev/null)
  indent=${current%%[! ]*}
  if [[ ${current#"$indent"} != "$old" ]]; then
    found=$(awk -v text="$old" -v want="$line" '
      { line = $0; sub(/^ +/, "", line) }
      line == text { gap = NR > want ? NR - want : want - NR; if (best == "" || gap < best) { best = gap; at = NR } }
      END { if (at != "") print at }' "$copy/$file" 2> /dev/null)
    if [[ -n $found ]]; then
      line=$found
      current=$(sed -n "${line}p" "$copy/$file")
      indent=${current%%[! ]*}
    fi
  fi
  if [[ ${current#"$indent"} != "$old" ]]; then
    verdict="GONE"
  else
    awk -v n="$line" -v text="$indent$new" 'NR == n { print text; next } { print }' \
      "$copy/$file" > "$copy/$file.mutant" && mv "$copy/$file.mutant" "$copy/$file"

    # A build error or a time-out kills nothing. The test runs on the build
    # just made, which it would otherwise make again.
    local build=build-${test#test-} status=build TIMEFORMAT='%U %S'
    { time {
      if make -C "$copy" --no-print-directory VARIANT="$variant" "$build" > "$log" 2>&1; then
        timeout "$timeout_s" make -C "$copy" --no-print-directory VARIANT="$variant" -o "$build" "$test" >> "$log" 2>&1
        status=$?
      fi
    }; } 2> "$work/$id.cpu"
    case $status in
      build) verdict="NO-BUILD" ;;
      0) verdict=$(prove_equivalent "$id" "$file" "$copy") ;;
      124) verdict="TIME-OUT" ;;
      *) verdict="KILLED" ;;
    esac
  fi

  # CPU time of the build and the test
  local cpu
  cpu=$(awk '{ printf "%d", $1 + $2 + 0.5 }' "$work/$id.cpu" 2> /dev/null)
  printf '%s\t%s\t%s\t%s:%s\n' "$id" "$verdict" "$test" "$file" "$line" > "$work/$id.result"
  printf '%-4s %-9s %-24s %-40s %5d CPU s\n' "$id" "$verdict" "$test" "$file:$line" "${cpu:-0}"
  [[ $verdict == KILLED || $verdict == EQUIVALENT ]] && rm -rf "$copy"
  return 0
}
export -f run_one prove_equivalent
export root work variant timeout_s

rows=$(awk -F'\t' '$1 ~ /^[0-9]+$/' "$table")
if [[ -n $rows ]]; then
  printf '%s\n' "$rows" | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}
fi

# =============================================================================
# Summary
# =============================================================================

declare -A waived=()
if [[ -f $waivers ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ $id =~ ^[0-9]+$ ]] && waived[$id]=$reason
  done < "$waivers"
fi
if ((${#waived[@]} > 2)); then
  echo "more than two waived mutants in $waivers"
  exit 1
fi

killed=0
equivalent=0
survived=0
waived_count=0
other=0
for result in "$work"/*.result; do
  [[ -e $result ]] || continue
  IFS=$'\t' read -r id verdict test place < "$result"
  case $verdict in
    KILLED) killed=$((killed + 1)) ;;
    EQUIVALENT) equivalent=$((equivalent + 1)) ;;
    SURVIVED)
      if [[ -n ${waived[$id]+set} ]]; then
        echo "waived: $id ${waived[$id]}"
        waived_count=$((waived_count + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) other=$((other + 1)) ;;
  esac
done

echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $waived_count waived, $other without a verdict"
((survived == 0 && other == 0))
