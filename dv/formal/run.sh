#!/usr/bin/env bash
# ==============================================================================
# run.sh : runs the proof tasks and tabulates their results
# ==============================================================================

set -u
TIMEFORMAT='%U %S'

out=$1
shift
limit=${FORMAL_TIME_LIMIT:-900}
here=$(cd "$(dirname "$0")" && pwd)

mkdir -p "$out"
summary="$out/summary.txt"
printf '%-8s %-12s %-7s %8s %8s\n' proof task result seconds cpu > "$summary"
failed=0
xfailed=0

# ------------------------------------------------------------------------------
# Each entry is proof:task[:xfail], the sby file and the task in it
# ------------------------------------------------------------------------------
for entry in "$@"; do
    IFS=: read -r proof task expect <<< "$entry"
    dir="$out/${proof}_$task"
    start=$(date +%s)
    rm -rf "$dir"
    # Processor time of the front end and the solvers, user and system
    { time { ( cd "$here" && TMPDIR=/tmp timeout "$limit" sby -f "$proof.sby" -d "$dir" "$task" ) \
        > "$out/${proof}_$task.log" 2>&1; }; } 2> "$out/${proof}_$task.cpu"
    rc=$?
    seconds=$(( $(date +%s) - start ))
    cpu=$(awk '{ printf "%d", $1 + $2 + 0.5 }' "$out/${proof}_$task.cpu")

    # Only a PASS counts. A time-out, an error or an unknown result fails.
    status=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
    [[ $rc -eq 124 ]] && status=TIMEOUT
    [[ -z "$status" ]] && status=ERROR
    if [[ $rc -ne 0 || "$status" != PASS ]]; then
        [[ "$status" == PASS ]] && status=ERROR
        grep -E "summary|ERROR" "$out/${proof}_$task.log" | tail -n 8
        if [[ "$expect" == xfail ]]; then
            xfailed=$((xfailed + 1))
            status="XFAIL($status)"
        else
            failed=$((failed + 1))
        fi
    elif [[ "$expect" == xfail ]]; then
        status=XPASS
    fi
    printf '%-8s %-12s %-7s %8d %8s\n' "$proof" "$task" "$status" "$seconds" "$cpu" | tee -a "$summary"
done

echo "$failed failed, $xfailed known to fail"
[[ $failed -eq 0 ]]
