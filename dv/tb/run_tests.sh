#!/usr/bin/env bash
# ==============================================================================
# run_tests.sh : runs the test list entries of one build
# ==============================================================================

set -u

binary=$1
list=$2
build=$3
out=$4
subset=${5:-}
wall_limit=${TB_WALL_LIMIT:-900}

passed=0
failed=0
xfailed=0
xpassed=0
ran=0

trim() {
    local text=$1
    text=${text#"${text%%[![:space:]]*}"}
    echo "${text%"${text##*[![:space:]]}"}"
}

# ------------------------------------------------------------------------------
# Entries of this build
# ------------------------------------------------------------------------------
while IFS='|' read -r name seed plusargs watchdog entry_build status; do
    name=$(trim "$name")
    [[ -z "$name" || "$name" == \#* ]] && continue
    entry_build=$(trim "$entry_build")
    [[ "$entry_build" != "$build" ]] && continue
    if [[ -n "$subset" ]] && ! grep -qw -- "$name" <<< "$subset"; then
        continue
    fi
    seed=$(trim "$seed")
    watchdog=$(trim "$watchdog")
    status=$(trim "$status")
    log="$out/$name.log"
    ran=$((ran + 1))

    # Tests of one build share a working folder and may end together, so
    # each writes its coverage file straight into the data folder under its
    # own name instead of through coverage.dat.
    coverage_file=()
    if [[ -n "${SCW_COVERAGE_DIR:-}" ]]; then
        mkdir -p "$SCW_COVERAGE_DIR"
        coverage_file=(+verilator+coverage+file+"$SCW_COVERAGE_DIR/$(basename "$binary")-$name-$$.dat")
    fi

    # The seed sets both the test and the random initial state.
    # shellcheck disable=SC2086
    timeout "$wall_limit" "$binary" $plusargs +seed="$seed" +watchdog="$watchdog" \
        +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+error+limit+100 \
        "${coverage_file[@]}" > "$log" 2>&1
    rc=$?

    if [[ $rc -eq 0 ]] && grep -q "^PASS " "$log" && ! grep -q "%Error" "$log"; then
        result=pass
    else
        result=fail
    fi
    [[ $rc -eq 124 ]] && echo "time-out after ${wall_limit} s" >> "$log"

    case "$status:$result" in
        xfail*:fail) xfailed=$((xfailed + 1)); echo "XFAIL $name (${status#xfail:})" ;;
        xfail*:pass) xpassed=$((xpassed + 1)); passed=$((passed + 1)); echo "XPASS $name" ;;
        *:pass)      passed=$((passed + 1)); echo "PASS  $name" ;;
        *:fail)      failed=$((failed + 1)); echo "FAIL  $name (log $log)" ;;
    esac
    grep -E "^(perf|align|client|relock):" "$log" | sed 's/^/      /'
done < "$list"

echo "$passed passed, $((failed + xfailed)) failed ($xfailed expected to fail, $xpassed passed against expectation)"
if [[ $ran -eq 0 ]]; then
    echo "no test of build $build selected"
    exit 1
fi
[[ $failed -eq 0 ]]
