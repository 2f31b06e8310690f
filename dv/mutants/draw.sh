#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw mutant lines and faults, and redraw lost rows
# ============================================================================
# Usage: draw.sh UNIT CONTROL DATA
#        draw.sh --since REVISION CONTROL DATA
#        draw.sh --refresh [RESULTS]
# The first form appends CONTROL rows on control lines and DATA rows on data
# lines of the unit's files (units.tsv) to mutants.tsv. The second draws the
# same way over the lines of every unit that were added since REVISION, each
# row going to the unit of its file. The third moves each row to its line's
# current number, moves rows whose line is gone, or that RESULTS of run.sh
# lists as not built, to removed.tsv, and redraws their share in the same unit
# and class. Rows already drawn are never redrawn.
set -euo pipefail
cd "$(dirname "$0")"
table=mutants.tsv
removed=removed.tsv
header_table='id\tunit\tfile\tline\tclass\told\tnew\ttest\twaiver\ttext\n'
header_removed='id\tunit\tfile\tline\tclass\told\tnew\ttest\treason\ttext\n'
[ -f "$table" ] || printf "$header_table" > "$table"
[ -f "$removed" ] || printf "$header_removed" > "$removed"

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

next_id() {
  awk -F'\t' 'FNR > 1 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table" "$removed"
}

# Lines taken: current lines of the table, and the text of removed rows
taken() {
  awk -F'\t' 'FNR > 1 && FILENAME == "'"$table"'" { print $3 "\t" $4 }
              FNR > 1 && FILENAME == "'"$removed"'" { print $3 "\ttext\t" $10 }' "$table" "$removed"
}

# Lines added since a revision, one "file<TAB>line" each
added_lines() {
  local revision=$1 file
  (cd ../.. && for file in $(git diff --name-only "$revision" -- rtl); do
    [ -f "$file" ] || continue
    git diff -U0 "$revision" -- "$file" | awk -v file="$file" '
      /^@@/ { split($3, range, ","); start = substr(range[1], 2) + 0
              count = (2 in range) ? range[2] + 0 : 1
              for (n = start; n < start + count; n++) print file "\t" n }'
  done)
}

# Unit of a file, from the patterns of units.tsv
unit_of() {
  local file=$1 unit pattern
  while IFS=$'\t' read -r unit _ pattern; do
    [ "$unit" = unit ] && continue
    for candidate in $(cd ../.. && echo $pattern); do
      [ "$candidate" = "$file" ] && { echo "$unit"; return 0; }
    done
  done < units.tsv
  return 0
}

# Append COUNT rows of CLASS for UNIT, drawn with shuf from a fixed seed.
# UNIT "added" draws over the lines of ADDED (file<TAB>line) of every unit.
pick() {
  local unit=$1 class=$2 count=$3 seed=$4 test files candidates lines next
  if [ "$unit" = added ]; then
    files=$(cut -f1 <<< "$ADDED" | sort -u)
  else
    test=$(awk -F'\t' -v unit="$unit" '$1 == unit { print $2 }' units.tsv)
    files=$(awk -F'\t' -v unit="$unit" '$1 == unit { print $3 }' units.tsv)
    [ -n "$test" ] || { echo "draw: unit $unit is not in units.tsv" >&2; exit 1; }
  fi
  [ "$count" -gt 0 ] || return 0

  candidates=$(mktemp)
  (cd ../.. && for file in $files; do
    [ -f "$file" ] || continue
    awk -v file="$file" '
      /^[ \t]*\/\// { next }
      /assert|assume|cover|\$display|\$error|localparam|parameter|typedef|import|input|output|for \(/ { next }
      { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); gsub(/\t/, " ", text)
        print file "\t" FNR "\t" text }
    ' "$file"
  done) > "$candidates"

  if [ "$class" = control ]; then
    lines=$(grep -E "$control_words" "$candidates" || true)
  else
    lines=$(grep -vE "$control_words" "$candidates" || true)
  fi
  rm -f "$candidates"
  if [ "$unit" = added ]; then
    lines=$(awk -F'\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } ($1 "\t" $2) in keep' \
      <(printf '%s\n' "$ADDED") <(printf '%s\n' "$lines") || true)
  fi
  next=$(next_id)
  local used
  used=$(taken)
  while IFS=$'\t' read -r file line text; do
    [ "$count" -gt 0 ] || break
    [ -n "$file" ] || continue
    grep -qxF -e "$file"$'\t'"$line" <<< "$used" && continue
    grep -qxF -e "$file"$'\ttext\t'"$text" <<< "$used" && continue
    local row_unit=$unit
    if [ "$unit" = added ]; then
      row_unit=$(unit_of "$file")
      [ -n "$row_unit" ] || continue
      test=$(awk -F'\t' -v unit="$row_unit" '$1 == unit { print $2 }' units.tsv)
    fi
    for operator in $(printf '%s\n' "${!operators[@]}" | shuf --random-source=<(yes "$seed$line")); do
      old=${operators[$operator]%%||||*}
      new=${operators[$operator]##*||||}
      if [[ "$text" == *"$old"* ]]; then
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\t%s\n' "M$next" "$row_unit" "$file" "$line" "$class" \
          "$old" "$new" "$test" "$text" >> "$table"
        echo "drawn M$next $file:$line ($class, '$old' -> '$new')"
        next=$((next + 1))
        count=$((count - 1))
        break
      fi
    done
  done < <(printf '%s\n' "$lines" | shuf --random-source=<(yes "$seed"))
  [ "$count" -eq 0 ] || echo "draw: $unit has too few $class lines, $count rows short" >&2
}

if [ "${1:-}" = --refresh ]; then
  # Rows to redraw, one "unit class" line each
  lost=$(python3 refresh.py "$table" "$removed" "${2:-}")
  while read -r unit class count; do
    [ -n "${unit:-}" ] || continue
    pick "$unit" "$class" "$count" "$unit-$class-redraw-$(next_id)"
  done <<< "$lost"
  exit 0
fi

if [ "${1:-}" = --since ]; then
  ADDED=$(added_lines "$2")
  pick added control "$3" "added-control-$2"
  pick added data "$4" "added-data-$2"
  exit 0
fi

unit=$1 control=$2 data=$3
pick "$unit" control "$control" "$unit-control"
pick "$unit" data "$data" "$unit-data"
