#!/usr/bin/env bash
# ============================================================================
# suite.sh : run named checks and count the results
# ============================================================================
# Each argument is NAME:COMMAND or NAME@FIRST:COMMAND. Up to SUITE_JOBS checks
# run at once, and each one's output is printed whole when it ends, after its
# wall and processor time. The ten costliest by processor time close the run.
# A free place goes to the first check in the order given that can start. A
# check named with @FIRST starts only after check FIRST has passed, and counts
# as failed without running if FIRST failed. A check that cannot run counts as
# failed. With SUITE_FAIL_FAST set, no check starts after the first failure,
# and the rest count as failed.

jobs=${SUITE_JOBS:-1}
logs=$(mktemp -d)
trap 'rm -rf "$logs"' EXIT

passed=0
failed=0
failures=()
index=0
cpu_total=0
declare -A names logfiles starts outcome processor
pending=("$@")

# Print and count one finished check. Processor time is the user and system
# time of the check and of every process that it waited for.
collect() {
  local pid=$1 status=$2 name=${names[$1]} cpu
  cpu=$(awk 'NR == 2 { total = 0
                       for (field = 1; field <= 2; field++) {
                         split($field, part, "m"); total += part[1] * 60 + part[2] }
                       printf "%d", total + 0.5 }' "${logfiles[$pid]%.log}.times" 2>/dev/null)
  cpu=${cpu:-unknown}
  echo "== $name ($((SECONDS - ${starts[$pid]})) s, $cpu s processor)"
  processor[$name]=$cpu
  if [ "$cpu" != unknown ]; then
    cpu_total=$((cpu_total + cpu))
  fi
  cat "${logfiles[$pid]}"
  if [ "$status" -eq 0 ]; then
    passed=$((passed + 1))
    outcome[$name]=passed
  else
    failed=$((failed + 1))
    failures+=("$name")
    outcome[$name]=failed
  fi
  unset "names[$pid]" "logfiles[$pid]" "starts[$pid]"
}

# Count a check that is not run
drop() {
  failed=$((failed + 1))
  failures+=("$1 (not run)")
  outcome[$1]=failed
}

# Start the first pending check whose first check has passed, drop those
# whose first check failed, and return 1 when none can start now
start_next() {
  local position item label name first command
  for position in "${!pending[@]}"; do
    item=${pending[$position]}
    label=${item%%:*}
    name=${label%%@*}
    first=
    [ "$label" != "$name" ] && first=${label#*@}
    if [ -n "${SUITE_FAIL_FAST:-}" ] && [ "$failed" -gt 0 ]; then
      unset "pending[$position]"
      drop "$name"
      continue
    fi
    if [ -n "$first" ]; then
      case ${outcome[$first]:-} in
        passed) ;;
        failed) unset "pending[$position]"; drop "$name"; continue ;;
        *) continue ;;
      esac
    fi
    unset "pending[$position]"
    command=${item#*:}
    index=$((index + 1))
    (
      bash -c "$command"
      status=$?
      times > "$logs/$index.times"
      exit $status
    ) > "$logs/$index.log" 2>&1 &
    names[$!]=$name
    logfiles[$!]=$logs/$index.log
    starts[$!]=$SECONDS
    return 0
  done
  return 1
}

while [ "${#pending[@]}" -gt 0 ] || [ "${#names[@]}" -gt 0 ]; do
  while [ "${#names[@]}" -lt "$jobs" ] && start_next; do :; done
  if [ "${#names[@]}" -eq 0 ]; then
    # Only checks whose first check never ran are left
    for item in "${pending[@]}"; do
      label=${item%%:*}
      drop "${label%%@*}"
    done
    pending=()
    break
  fi
  wait -n -p done_pid
  collect "$done_pid" $?
done

# Costliest checks by processor time
echo "processor time of all checks: $cpu_total s"
for name in "${!processor[@]}"; do
  echo "${processor[$name]} $name"
done | sort -k1,1nr | head -n 10 | awk '{ printf "  %6s s  %s\n", $1, $2 }'

for name in "${failures[@]}"; do
  echo "FAILED: $name"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
