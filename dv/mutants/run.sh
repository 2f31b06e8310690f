#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# Usage: run.sh TABLE [UNIT...]      rows of the units (all when none), then
#                                    the tally
#        run.sh --id ID TABLE        one row
#        run.sh --order TABLE        ID:BENCH of every row, in run order
#        run.sh --tally TABLE [UNIT...]
# A mutant is killed when its test fails after a clean build, the bench's
# cycle watchdog included. A build error, a lint failure or a wall-clock
# time-out is reported and never counts as a kill, and fails the run.
# Survivors fail the run unless the table proves them equivalent, with a
# proof recorded for the current inputs, or waives them. MUTANT_JOBS rows run
# at once.
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
work=$root/build/mutants
rows=$work/rows
time_limit=${MUTANT_TIME_LIMIT:-1800}

# The copies share the compiler cache of the main tree, with paths taken
# relative to it, also when this script runs outside make
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}

# Benches by the time that one of their rows takes, longest first. Rows start
# in this order, and within a bench the survivors come first because they
# run the whole test, so that the last rows to end are short.
bench_order=${BENCH_ORDER:-proc wmem regs txfrm enc ohp stat rxalign}

mode=all
case ${1:-} in
  --id | --order | --tally) mode=${1#--}; shift ;;
esac
if [ "$mode" = id ]; then
  id=$1
  shift
fi
table=$(cd "$(dirname "$1")" && pwd)/$(basename "$1")
shift
units=" $* "

# ----------------------------------------------------------------------------
# Run order
# ----------------------------------------------------------------------------
if [ "$mode" = order ]; then
  awk -F'\t' -v order="$bench_order" 'BEGIN { count = split(order, names, " ");
      for (i = 1; i <= count; i++) rank[names[i]] = i }
    NR > 1 { bench = $8; sub(/.*\//, "", bench);
      printf "%d %d %d %s:%s\n", (bench in rank) ? rank[bench] : 0, ($9 == "") ? 1 : 0, NR, $1, bench }' "$table" |
    sort -k1,1n -k2,2n -k3,3n | cut -d' ' -f4
  exit 0
fi

# The table must be committed before it is run
if [ "$mode" != tally ] && git -C "$root" rev-parse --git-dir > /dev/null 2>&1 &&
    ! git -C "$root" diff --quiet HEAD -- "${table#"$root"/}" 2>/dev/null; then
  echo "mutants: $table has changes that are not committed" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# One row
# ----------------------------------------------------------------------------
run_row() {
  local id=$1 unit file line old new test waiver text copy stages stage steps step args
  local failed_step started status elapsed testing begun outcome
  IFS=$'\037' read -r id unit file line old new test waiver text < <(awk -F'\t' -v id="$id" \
    '$1 == id { printf "%s\037%s\037%s\037%s\037%s\037%s\037%s\037%s\037%s\n", $1, $2, $3, $4, $6, $7, $8, $9, $10 }' "$table")
  [ -n "${file:-}" ] || { echo "broken $1 not in the table"; return; }
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")

  # Coverage of a faulted copy must not reach the data of make coverage.
  # The first failing check of a bench is enough for a kill.
  unset SCW_COVERAGE_DIR
  export SUITE_FAIL_FAST=1

  # Build and lint everything that the test target compiles or lints first,
  # so that only a failure of the bench itself is a kill. The test target
  # then skips the lint that passed here. A bench with several builds runs in
  # stages that each build and test one of them, so that a row killed early
  # builds no more than its failing run needs. Each stage is the make
  # arguments, then its build steps, split by ';'.
  case $test in
    dv/unit/proc) stages=(";build;lint Z=40;lint Z=160") ;;
    dv/unit/regs) stages=("PARTS=full40;build;lint" "PARTS=rxonly40;build" "PARTS=ram;build") ;;
    dv/unit/wmem) stages=("BUILDS=z40_p3;build" "BUILDS=z40_p12;build") ;;
    *) stages=(";build") ;;
  esac

  started=$SECONDS
  testing=0
  outcome=passed
  if ! python3 "$here/apply.py" "$copy/$file" "$line" "$old" "$new" "$text"; then
    outcome=gone
  fi
  for stage in "${stages[@]}"; do
    [ "$outcome" = passed ] || break
    IFS=';' read -r -a steps <<< "$stage"
    args=${steps[0]}
    if ! failed_step=$(for step in "${steps[@]:1}"; do
        # shellcheck disable=SC2086
        timeout -k 30 "$time_limit" make -s -C "$copy/$test" $step $args >> "$copy/build.log" 2>&1 ||
          { echo "$step $args"; exit 1; }
      done); then
      outcome=broken
      break
    fi

    # The stages of the test share one wall-clock limit
    if [ "$testing" -ge "$time_limit" ]; then
      outcome=timeout
      break
    fi
    begun=$SECONDS
    # shellcheck disable=SC2086
    timeout -k 30 "$((time_limit - testing))" make -s -C "$copy/$test" test LINTED=1 $args \
      >> "$copy/test.log" 2>&1
    status=$?
    testing=$((testing + SECONDS - begun))
    if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
      outcome=timeout
    elif [ "$status" -ne 0 ]; then
      outcome=killed
    fi
  done
  elapsed=$((SECONDS - started))

  case $outcome in
    gone) echo "broken $id $file:$line line gone or changed" ;;
    broken) echo "broken $id $file:$line build error in make $failed_step (not a kill)" ;;
    timeout) echo "timeout $id $file:$line after ${time_limit} s (not a kill)" ;;
    killed)
      echo "killed $id $file:$line by $test in ${elapsed} s"
      rm -rf "$copy"
      ;;
    *)
      if [[ "$waiver" == equivalent:* ]]; then
        echo "equivalent $id $file:$line survived, $waiver"
      elif [ -n "$waiver" ]; then
        echo "waived $id $file:$line survived, waived: $waiver"
      else
        echo "survived $id $file:$line ($old -> $new, $test)"
      fi
      ;;
  esac
}

if [ "$mode" = id ]; then
  mkdir -p "$rows"
  result=$(run_row "$id")
  echo "$result" | tee "$rows/$id.txt"
  exit 0
fi

# ----------------------------------------------------------------------------
# Every row of the units, longest bench first
# ----------------------------------------------------------------------------
selected=$(awk -F'\t' -v units="$units" 'NR > 1 && (units == "  " || index(units, " " $2 " ")) { print $1 }' "$table")
if [ "$mode" = all ]; then
  rm -rf "$rows"
  mkdir -p "$rows"
  jobs=${MUTANT_JOBS:-$(nproc)}
  bash "$0" --order "$table" | cut -d: -f1 | grep -Fxf <(echo "$selected") |
    xargs -P "$jobs" -I '{}' bash "$0" --id '{}' "$table"
fi

# ----------------------------------------------------------------------------
# Tally
# ----------------------------------------------------------------------------
results=$work/results.txt
for id in $selected; do
  cat "$rows/$id.txt" 2>/dev/null
done > "$results"

# A survivor counts as equivalent only while its proof holds. A proof whose
# inputs (row, RTL files, proof files) differ from those of its recorded run
# runs again here, with the control faults.
proved=$(awk '$1 == "equivalent" { print $2 }' "$results" | tr '\n' ' ')
proofs_failed=0
if [ -n "$proved" ]; then
  # shellcheck disable=SC2086
  stale=$(bash "$here/eqy/prove.sh" --stale $proved | tr '\n' ' ')
  echo "mutants: proofs of $proved; inputs changed since the recorded proof: ${stale:-none}"
  if [ -n "$stale" ]; then
    # shellcheck disable=SC2086
    EQY_BUILD=$work/eqy bash "$here/eqy/prove.sh" $stale control || proofs_failed=1
  fi
fi

count=$(wc -l < "$results")
expected=$(echo "$selected" | grep -c .)
killed=$(grep -c '^killed' "$results")
survived=$(grep -c '^survived' "$results")
waived=$(grep -c '^waived' "$results")
broken=$(grep -c '^broken' "$results")
timeouts=$(grep -c '^timeout' "$results")
equivalent=$(grep -c '^equivalent' "$results")
echo "mutants: $count of $expected run, $killed killed, $equivalent proved equivalent, $survived survived," \
  "$waived waived, $broken not built, $timeouts timed out"
[ "$proofs_failed" -eq 0 ] || echo "mutants: a proof of equivalence no longer holds"
[ "$count" -gt 0 ] && [ "$count" -eq "$expected" ] && [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] &&
  [ "$timeouts" -eq 0 ] && [ "$waived" -le 2 ] && [ "$proofs_failed" -eq 0 ]
