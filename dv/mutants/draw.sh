#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw one unit's mutant lines and faults
# ============================================================================
# Usage: draw.sh UNIT TEST CONTROL DATA FILE...
# Appends CONTROL rows on control lines and DATA rows on data lines of FILE...
# to mutants.tsv. Rows already in the table are never redrawn.
set -euo pipefail
cd "$(dirname "$0")"
table=mutants.tsv
unit=$1 test=$2 control=$3 data=$4
shift 4

# Fixed operator list: old text, new text
operators=(
  ' == |||| != '
  ' != |||| == '
  ' && |||| || '
  ' || |||| && '
  ' + 1|||| + 2'
  ' - 1|||| - 2'
  "1'b1||||1'b0"
  "1'b0||||1'b1"
  ' & |||| | '
  ' | |||| & '
  ' ^ |||| ~^ '
  ' < |||| <= '
  ' > |||| >= '
  '(~||||('
  '(!||||('
)
control_words='valid|ready|state|phase|slot|count|cnt|pending|lock|busy|arm|start|enable|rst|hit|miss|frame|pos|idx|ptr|addr|sel|last|first|term|skip|mask|commit|done|claim|in_use|running|deliver|priming|chain'

[ -f "$table" ] || printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\twaiver\n' > "$table"
next_id() {
  awk -F'\t' 'FNR > 1 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table" removed.tsv
}
next=$(next_id)

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in "$@"; do
  awk -v file="$file" '
    /^[ \t]*\/\// { next }
    /assert|assume|cover|\$display|\$error|localparam|parameter|typedef|import|input|output|for \(/ { next }
    { print file "\t" FNR "\t" $0 }
  ' "../../$file"
done > "$candidates"

pick() {
  local class=$1 count=$2 seed=$3
  local lines
  if [ "$class" = control ]; then
    lines=$(grep -E "$control_words" "$candidates" || true)
  else
    lines=$(grep -vE "$control_words" "$candidates" || true)
  fi
  printf '%s\n' "$lines" | shuf --random-source=<(yes "$seed") | while IFS=$'\t' read -r file line text; do
    [ "$count" -gt 0 ] || break
    grep -qP "\t$file\t$line\t" "$table" removed.tsv && continue
    for operator in $(printf '%s\n' "${!operators[@]}" | shuf --random-source=<(yes "$seed$line")); do
      old=${operators[$operator]%%||||*}
      new=${operators[$operator]##*||||}
      if [[ "$text" == *"$old"* ]]; then
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$next" "$unit" "$file" "$line" "$class" "$old" "$new" "$test" >> "$table"
        next=$((next + 1))
        count=$((count - 1))
        break
      fi
    done
  done
}

pick control "$control" "$unit-control"
next=$(next_id)
pick data "$data" "$unit-data"
