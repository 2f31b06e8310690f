#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# Usage: run.sh TABLE [UNIT...]
# A mutant is killed when its test fails after a clean build. A build error
# is reported and never counts as a kill. Survivors fail the run unless the
# table marks them waived. JOBS rows run at once.
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
work=$root/build/mutants

# One row, run by the loop below
if [ "${1:-}" = --row ]; then
  IFS=$'\037' read -r id unit file line old new test waiver <<< "$2"
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")
  if ! python3 "$here/apply.py" "$copy/$file" "$line" "$old" "$new"; then
    echo "broken $id $file:$line line gone"
  elif ! make -s -C "$copy/$test" build > "$copy/build.log" 2>&1; then
    echo "broken $id $file:$line build error (not a kill)"
  elif make -s -C "$copy/$test" test > "$copy/test.log" 2>&1; then
    if [[ "$waiver" == equivalent:* ]]; then
      echo "equivalent $id $file:$line survived, $waiver"
    elif [ -n "$waiver" ]; then
      echo "waived $id $file:$line survived, waived: $waiver"
    else
      echo "survived $id $file:$line ($old -> $new, $test)"
    fi
  else
    echo "killed $id $file:$line by $test"
    rm -rf "$copy"
  fi
  exit 0
fi

table=$(cd "$(dirname "$1")" && pwd)/$(basename "$1")
shift
units=" $* "
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"
results=$work/results.txt

awk -F'\t' -v units="$units" 'NR > 1 && (units == "  " || index(units, " " $2 " ")) {
  printf "%s\037%s\037%s\037%s\037%s\037%s\037%s\037%s\n", $1, $2, $3, $4, $6, $7, $8, $9 }' "$table" |
  tr '\n' '\0' | xargs -0 -P "$jobs" -n 1 bash "$0" --row | tee "$results"

rows=$(wc -l < "$results")
killed=$(grep -c '^killed' "$results")
survived=$(grep -c '^survived' "$results")
waived=$(grep -c '^waived' "$results")
broken=$(grep -c '^broken' "$results")
equivalent=$(grep -c '^equivalent' "$results")
echo "mutants: $rows run, $killed killed, $equivalent proved equivalent, $survived survived, $waived waived, $broken not built"
[ "$rows" -gt 0 ] && [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] && [ "$waived" -le 2 ]
