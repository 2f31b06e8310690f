#!/usr/bin/env bash
# ============================================================================
# suite.sh : run named checks and count the results
# ============================================================================
# Each argument is NAME:COMMAND. Up to SUITE_JOBS checks run at once, in the
# order given, and each one's output is printed whole when it ends. A check
# that cannot run counts as failed. With SUITE_FAIL_FAST set, no check starts
# after the first failure, and the rest count as failed.

jobs=${SUITE_JOBS:-1}
logs=$(mktemp -d)
trap 'rm -rf "$logs"' EXIT

passed=0
failed=0
failures=()
index=0
declare -A names logfiles starts

# Print and count one finished check
collect() {
  local pid=$1 status=$2 name=${names[$1]}
  echo "== $name ($((SECONDS - ${starts[$pid]})) s)"
  cat "${logfiles[$pid]}"
  if [ "$status" -eq 0 ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name")
  fi
  unset "names[$pid]" "logfiles[$pid]" "starts[$pid]"
}

for item in "$@"; do
  while [ "${#names[@]}" -ge "$jobs" ]; do
    wait -n -p done_pid
    collect "$done_pid" $?
  done
  if [ -n "${SUITE_FAIL_FAST:-}" ] && [ "$failed" -gt 0 ]; then
    failed=$((failed + 1))
    failures+=("${item%%:*} (not run)")
    continue
  fi
  name=${item%%:*}
  command=${item#*:}
  index=$((index + 1))
  bash -c "$command" > "$logs/$index.log" 2>&1 &
  names[$!]=$name
  logfiles[$!]=$logs/$index.log
  starts[$!]=$SECONDS
done
while [ "${#names[@]}" -gt 0 ]; do
  wait -n -p done_pid
  collect "$done_pid" $?
done

for name in "${failures[@]}"; do
  echo "FAILED: $name"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
