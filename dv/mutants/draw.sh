#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw one-line RTL faults of a unit into the table
# =============================================================================

set -euo pipefail

if (($# < 2)); then
  echo "usage: dv/mutants/draw.sh UNIT COUNT [SEED]   (for example dsc_free 3)" >&2
  exit 2
fi

unit=$1
count=$2
seed=${3:-$unit}
root=$(cd "$(dirname "$0")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/table.tsv}
cd "$root"

# Fixed byte stream for shuf, so a draw repeats exactly
random_stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -md sha256 < /dev/zero 2> /dev/null
}

mapfile -t files < <(find rtl -name "$unit.sv" -o -name "${unit}_*.sv" | grep -v '_chk\.sv$' | sort)
if ((${#files[@]} == 0)); then
  echo "no RTL files of $unit under rtl/" >&2
  exit 1
fi
[[ -f $table ]] || { echo "table $table is missing" >&2; exit 1; }

# =============================================================================
# Candidate lines
# =============================================================================

# Each candidate: file, line, class (control or data), applicable operators
candidates=$(awk -v OFS='\t' '
  FNR == 1 { depth = 0; in_block = 0; in_assign = 0 }
  {
    code = $0
    sub(/\/\/.*/, "", code)
    starts_block = (code ~ /^[ ]*always_(ff|comb|latch)/)
    if (starts_block) { in_block = 1; depth = 0; opened = 0 }
    if (code ~ /^[ ]*assign /) in_assign = 1
    logic_line = in_block || in_assign

    ops = ""
    if (code ~ /(^|[^a-z_])if \(/) ops = ops ",invert"
    if (code ~ / (==|!=) /) ops = ops ",equality"
    if (code ~ / (<|>|>=) /) ops = ops ",relation"
    if (code ~ / (&&|\|\||&|\|) /) ops = ops ",and_or"
    if (code ~ / (\+|-) /) ops = ops ",plus_minus"
    if (code ~ /1.b[01]|[^0-9A-Za-z_]\x27[01]([^0-9A-Za-z_]|$)/) ops = ops ",constant"
    if (code ~ / (&&|\|\|) !?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])* *[);?]/) ops = ops ",drop_term"
    if (code ~ /![A-Za-z_(]/) ops = ops ",drop_not"

    skip = (code ~ /^[ ]*(`|import|module|localparam|parameter|typedef|input|output|logic|wire|genvar|for \()/) \
        || (code ~ /\) begin : /) \
        || ($0 ~ /\t/) || (!starts_block && code ~ /^[ ]*(always|end|begin)/ && ops == "")
    condition = (code ~ /(^|[^a-z_])(if|case) \(| \? | (==|!=|<|>|>=|&&|\|\|) /)
    if (ops != "" && !skip) {
      class = (logic_line && condition) ? "control" : "data"
      print FILENAME, FNR, class, substr(ops, 2)
    }

    # Track the extent of the current always block or assign
    if (in_block) {
      line = " " code " "
      opens = gsub(/[^a-z_]begin[^a-z_]/, "&", line)
      closes = gsub(/[^a-z_]end[^a-z_]/, "&", line)
      depth += opens - closes
      if (opens > 0) opened = 1
      if ((opened && depth <= 0) || (!opened && code ~ /;/)) in_block = 0
    }
    if (in_assign && code ~ /;/) in_assign = 0
  }
' "${files[@]}")

# Lines already in the table are not drawn again
taken=$(awk -F'\t' '!/^#/ && NR > 1 && $1 ~ /^[0-9]+$/ { print $3 "\t" $4 }' "$table")
candidates=$(awk -F'\t' -v taken="$taken" '
  BEGIN { n = split(taken, rows, "\n"); for (i = 1; i <= n; i++) seen[rows[i]] = 1 }
  !(($1 "\t" $2) in seen)
' <<< "$candidates")

# =============================================================================
# Draw
# =============================================================================

control_wanted=$(((count + 1) / 2))
control=$(awk -F'\t' '$3 == "control"' <<< "$candidates" | shuf --random-source=<(random_stream "$seed-control"))
data=$(awk -F'\t' '$3 == "data"' <<< "$candidates" | shuf --random-source=<(random_stream "$seed-data"))
drawn=$( {
  head -n "$control_wanted" <<< "$control"
  head -n "$((count - control_wanted))" <<< "$data"
  tail -n +"$((control_wanted + 1))" <<< "$control"
  tail -n +"$((count - control_wanted + 1))" <<< "$data"
} | awk -v count="$count" 'NF && drawn++ < count')

if [[ -z $drawn ]]; then
  echo "no candidate lines left in $unit" >&2
  exit 1
fi

# =============================================================================
# Faults
# =============================================================================

# mutate OPERATOR TEXT: print TEXT with the first applicable change made
mutate() {
  awk -v op="$1" -v text="$2" '
    function swap(s, pattern, from, to,   start) {
      if (!match(s, pattern)) return s
      start = RSTART + index(substr(s, RSTART, RLENGTH), from) - 1
      return substr(s, 1, start - 1) to substr(s, start + length(from))
    }
    function invert(s,   start, depth, i, c) {
      if (!match(s, /if \(/)) return s
      start = RSTART + 4
      depth = 1
      for (i = start; i <= length(s); i++) {
        c = substr(s, i, 1)
        if (c == "(") depth++
        if (c == ")" && --depth == 0) break
      }
      return substr(s, 1, start - 1) "!(" substr(s, start, i - start) ")" substr(s, i)
    }
    BEGIN {
      s = text
      if (op == "invert") s = invert(s)
      else if (op == "equality") s = (match(s, / == /) && !(match(s, / != /) && RSTART < index(s, " == "))) \
        ? swap(s, " == ", "==", "!=") : swap(s, " != ", "!=", "==")
      else if (op == "relation") {
        if (match(s, / >= /)) s = swap(s, " >= ", ">=", ">")
        else if (match(s, / < /)) s = swap(s, " < ", "<", "<=")
        else s = swap(s, " > ", ">", ">=")
      }
      else if (op == "and_or") {
        if (match(s, / && /)) s = swap(s, " && ", "&&", "||")
        else if (match(s, / \|\| /)) s = swap(s, " \\|\\| ", "||", "&&")
        else if (match(s, / & /)) s = swap(s, " & ", "&", "|")
        else s = swap(s, " \\| ", "|", "&")
      }
      else if (op == "plus_minus") s = (match(s, / \+ /)) ? swap(s, " \\+ ", "+", "-") : swap(s, " - ", "-", "+")
      else if (op == "constant") {
        if (match(s, /1.b[01]/)) s = substr(s, 1, RSTART + 2) (substr(s, RSTART + 3, 1) == "0" ? "1" : "0") substr(s, RSTART + 4)
        else if (match(s, /[^0-9A-Za-z_]\x27[01]/)) s = substr(s, 1, RSTART + 1) (substr(s, RSTART + 2, 1) == "0" ? "1" : "0") substr(s, RSTART + 3)
      }
      else if (op == "drop_term") {
        if (match(s, / (&&|\|\|) !?[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])*/)) s = substr(s, 1, RSTART - 1) substr(s, RSTART + RLENGTH)
      }
      else if (op == "drop_not") {
        if (match(s, /![A-Za-z_(]/)) s = substr(s, 1, RSTART - 1) substr(s, RSTART + 1)
      }
      print s
    }'
}

next_id=$(awk -F'\t' '$1 ~ /^[0-9]+$/ && $1 > max { max = $1 } END { print max + 1 }' "$table")
added=0
while IFS=$'\t' read -r file line class ops; do
  old=$(sed -n "${line}p" "$file" | sed 's/^ *//')
  new=$old
  for op in $(tr ',' '\n' <<< "$ops" | shuf --random-source=<(random_stream "$seed-$file-$line")); do
    new=$(mutate "$op" "$old")
    [[ $new != "$old" ]] && break
  done
  if [[ $new == "$old" ]]; then
    echo "skipped $file:$line, no operator changes it" >&2
    continue
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$old" "$new" "test-$unit" >> "$table"
  echo "added $next_id: $file:$line ($class, $op)"
  next_id=$((next_id + 1))
  added=$((added + 1))
done <<< "$drawn"

echo "$added rows added to $table"
