#!/usr/bin/env bash
# ============================================================================
# suite.sh : run named checks and count the results
# ============================================================================
# Each argument is NAME:COMMAND. A check that cannot run counts as failed.

passed=0
failed=0
failures=()
for item in "$@"; do
  name=${item%%:*}
  command=${item#*:}
  echo "== $name"
  if bash -c "$command"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name")
  fi
done

for name in "${failures[@]}"; do
  echo "FAILED: $name"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
