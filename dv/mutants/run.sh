#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# Usage: run.sh TABLE [UNIT...]
# A mutant is killed when its test fails after a clean build. A build error
# is reported and never counts as a kill. Survivors fail the run unless the
# table marks them waived.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$1
shift
units=" $* "
work=$root/build/mutants
mkdir -p "$work"

killed=0
survived=0
broken=0
while IFS=$'\t' read -r id unit file line class old new test waiver; do
  [ "$id" = id ] && continue
  if [ "$units" != "  " ] && [[ "$units" != *" $unit "* ]]; then
    continue
  fi

  # Copy of the tracked tree
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")

  # One-line fault
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split('\n')
if old not in text[line - 1]:
    sys.exit(1)
text[line - 1] = text[line - 1].replace(old, new, 1)
open(path, 'w').write('\n'.join(text))
PY
  then
    echo "$id $file:$line line gone"
    broken=$((broken + 1))
    continue
  fi

  if ! make -s -C "$copy/$test" build > "$copy/build.log" 2>&1; then
    echo "$id $file:$line build error (not a kill)"
    broken=$((broken + 1))
    continue
  fi
  if make -s -C "$copy/$test" test > "$copy/test.log" 2>&1; then
    if [ -n "${waiver:-}" ]; then
      echo "$id $file:$line survived, waived: $waiver"
    else
      echo "$id $file:$line SURVIVED ($old -> $new, $test)"
      survived=$((survived + 1))
    fi
  else
    echo "$id $file:$line killed by $test"
    killed=$((killed + 1))
    rm -rf "$copy"
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $broken not built"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
