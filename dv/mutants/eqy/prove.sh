#!/usr/bin/env bash
# ============================================================================
# prove.sh : equivalence proofs of the surviving mutants
# ============================================================================
# Usage: prove.sh [ID...]
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
table=$root/dv/mutants/mutants.tsv
build=$root/build/eqy
jobs=$(nproc)
ids=${*:-M17 M18 M19 M20 control}

# Copy FILE to DEST with the row's fault, or with OLD -> NEW when given
apply_fault() {
  local id=$1 dest=$2 file line old new
  IFS=$'\t' read -r _ _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "${file:-}" ] || { echo "$id not in the table"; return 1; }
  [ $# -ge 4 ] && { old=$3; new=$4; }
  python3 - "$root/$file" "$dest" "$line" "$old" "$new" <<'PY'
import sys
source, dest, line, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
text = open(source).read().split('\n')
if old not in text[line - 1]:
    sys.exit('line %d does not hold %r' % (line, old))
text[line - 1] = text[line - 1].replace(old, new, 1)
open(dest, 'w').write('\n'.join(text))
PY
}

# Gold and gate folders for one unit file
setup() {
  local work=$1 unit=$2
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  cp "$root/rtl/scw_pkg.sv" "$root/rtl/$unit" "$work/gold/"
}

# EXPECT is PASS for the mutant and FAIL for a control fault
run_eqy() {
  local name=$1 id=$2 unit=$3 expect=$4 work=$build/$1
  shift 4
  setup "$work" "$unit"
  apply_fault "$id" "$work/gate/$unit" "$@" || return 1
  (cd "$work" && eqy -f -j "$jobs" -d work "$here/$id.eqy" > eqy.log 2>&1)
  local status=ERROR
  for s in PASS FAIL UNKNOWN TIMEOUT; do
    [ -f "$work/work/$s" ] && status=$s
  done
  if [ "$status" = "$expect" ]; then
    echo "$name $status as expected"
    return 0
  fi
  echo "$name $status, expected $expect (see build/eqy/$name/eqy.log)"
  return 1
}

# Miter of the original and faulted cnp under the processor's slot sequence.
# EXPECT is PASS for the mutant and FAIL for the control fault.
run_miter() {
  local name=$1 expect=$2 work=$build/$1
  shift 2
  setup "$work" scw_cnp.sv
  apply_fault M19 "$work/gate/scw_cnp.sv" "$@" || return 1
  sed -i 's/^module scw_cnp$/module scw_cnp_mutant/' "$work/gate/scw_cnp.sv"
  grep -q '^module scw_cnp_mutant$' "$work/gate/scw_cnp.sv" || { echo "$name: rename failed"; return 1; }
  cp "$here/M19.sby" "$here/m19_miter.sv" "$work/"
  (cd "$work" && sby -f M19.sby > sby.log 2>&1)
  local status
  status=$(awk '{print $1}' "$work/M19/status" 2>/dev/null)
  if [ "$status" = "$expect" ]; then
    echo "$name $status as expected"
    return 0
  fi
  echo "$name ${status:-ERROR}, expected $expect (see build/eqy/$name/sby.log)"
  return 1
}

# --------------------------------------------------------------------------
# Proofs
# --------------------------------------------------------------------------
failed=0
for id in $ids; do
  case $id in
    M17 | M18) run_eqy "$id" "$id" scw_perm.sv PASS || failed=$((failed + 1)) ;;
    M20) run_eqy M20 M20 scw_cnp.sv PASS || failed=$((failed + 1)) ;;
    control)
      # The eqy flow must catch a shifter that loses its last stage
      run_eqy M17_control M17 scw_perm.sv FAIL " < HALF_SHIFT_W" " < HALF_SHIFT_W - 1" ||
        failed=$((failed + 1))
      ;;
    M19)
      run_miter M19 PASS || failed=$((failed + 1))
      # The same miter must catch a parity that starts inverted
      run_miter M19_control FAIL "? '0 :" "? '1 :" || failed=$((failed + 1))
      ;;
    *) echo "$id has no proof here"; failed=$((failed + 1)) ;;
  esac
done

echo "proofs: $failed failed"
[ "$failed" -eq 0 ]
