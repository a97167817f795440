#!/usr/bin/env bash
# =============================================================================
# elab_boxes.sh : refuse black boxes other than the allowed ones
# =============================================================================

set -euo pipefail

elab_file=$1
shift
allowed=" $* "

# Instances in the flat elaborated module are library cells or black boxes
boxes=$(awk '
  $NF == "(" && $1 ~ /^[A-Za-z_][A-Za-z0-9_$]*$/ &&
  $1 !~ /^(module|function|task|if|for|case|casez|casex|always|assign)$/ { print $1 }
' "$elab_file" | sort -u)

status=0
for box in $boxes; do
  if [[ $allowed != *" $box "* ]]; then
    echo "black box not allowed: $box"
    status=1
  fi
done

echo "black boxes: ${boxes:-none}" | tr '\n' ' '
echo
exit $status
