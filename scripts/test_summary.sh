#!/usr/bin/env bash
# =============================================================================
# test_summary.sh : test results, known issues and the closing count
# =============================================================================

set -uo pipefail

result_dir=$1
known_file=$2
shift 2

declare -A reason=()
if [[ -f $known_file ]]; then
  while read -r name text; do
    [[ -z $name || $name == \#* ]] && continue
    reason[$name]=${text:-no reason given}
  done < "$known_file"
fi

passed=0
failed=0
known_lines=()
for name in "$@"; do
  result=$(cat "$result_dir/$name.result" 2>/dev/null || echo FAIL)
  if [[ -n ${reason[$name]+set} ]]; then
    note=${reason[$name]}
    [[ $result == PASS ]] && note="$note (passes now)"
    known_lines+=("$(printf '  %-5s %-40s %s' "$result" "$name" "$note")")
  elif [[ $result == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "failed: $name (log: $result_dir/$name.log)"
  fi
done

# Known issues run but are counted apart
if ((${#known_lines[@]})); then
  echo "Known issues, not counted:"
  printf '%s\n' "${known_lines[@]}"
fi

echo "$passed passed, $failed failed"
((failed == 0))
