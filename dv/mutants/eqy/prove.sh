#!/usr/bin/env bash
# ============================================================================
# prove.sh : equivalence proofs of the surviving mutants
# ============================================================================
# Usage: prove.sh [ID...]
#        prove.sh --stale ID...
# A proof that ends as expected records the digest of its inputs in
# proofs.tsv. The second form lists the IDs whose record is missing or no
# longer matches their inputs.
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
table=$root/dv/mutants/mutants.tsv
records=$here/proofs.tsv
build=${EQY_BUILD:-$root/build/eqy}
jobs=${EQY_JOBS:-$(nproc)}

# Copy FILE to DEST with the row's fault, or with OLD -> NEW (on LINE) when
# given
apply_fault() {
  local id=$1 dest=$2 file line old new
  IFS=$'\t' read -r _ _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "${file:-}" ] || { echo "$id not in the table"; return 1; }
  [ $# -ge 4 ] && { old=$3; new=$4; }
  [ $# -ge 5 ] && line=$5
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

# Further files read around the faulted unit, interfaces and port wrappers
extra_files() {
  case $1 in
    M9) echo "rtl/scw_cfg_if.sv rtl/scw_rxword_if.sv rtl/scw_rxctl_if.sv rtl/scw_event_if.sv" \
      "rtl/scw_rxalign_prbs.sv rtl/scw_rxalign_search.sv dv/mutants/eqy/rxalign_top.sv" ;;
    M30) echo "rtl/scw_entry_if.sv rtl/scw_exit_if.sv rtl/scw_event_if.sv rtl/scw_ram_1r1w.sv" \
      "rtl/scw_wmem_seg.sv dv/mutants/eqy/wmem_top.sv" ;;
    M31) echo "rtl/scw_frame_pkg.sv rtl/scw_cfg_if.sv rtl/scw_rxword_if.sv rtl/scw_arm_if.sv rtl/scw_rxctl_if.sv" \
      "rtl/scw_event_if.sv rtl/scw_entry_if.sv rtl/scw_ram_1r1w.sv" ;;
    M58) echo "rtl/scw_ohp_vote.sv" ;;
  esac
}

# Gold and gate folders for one unit file
setup() {
  local work=$1 unit=$2 id=$3 f
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  cp "$root/rtl/scw_pkg.sv" "$root/rtl/$unit" "$work/gold/"
  for f in $(extra_files "$id"); do cp "$root/$f" "$work/gold/"; done
}

# EXPECT is PASS for the mutant and FAIL for a control fault
run_eqy() {
  local name=$1 id=$2 unit=$3 expect=$4 work=$build/$1 start=$SECONDS
  shift 4
  setup "$work" "$unit" "$id"
  apply_fault "$id" "$work/gate/$unit" "$@" || return 1
  (cd "$work" && eqy -f -j "$jobs" -d work "$here/$id.eqy" > eqy.log 2>&1)
  local status=ERROR
  for s in PASS FAIL UNKNOWN TIMEOUT; do
    [ -f "$work/work/$s" ] && status=$s
  done
  if [ "$status" = "$expect" ]; then
    echo "$name $status as expected ($((SECONDS - start)) s)"
    return 0
  fi
  echo "$name $status, expected $expect (see $work/eqy.log)"
  return 1
}

# Equivalence of the whole flattened unit by matched names, with every
# register of both copies matched. EXPECT is PASS for the mutant and FAIL for
# a control fault, which must leave cells unproven.
run_equiv() {
  local name=$1 id=$2 unit=$3 expect=$4 work=$build/$1 start=$SECONDS
  shift 4
  setup "$work" "$unit" "$id"
  apply_fault "$id" "$work/gate/$unit" "$@" || return 1
  cp "$here/$id.ys" "$work/"
  [ -f "$here/$id.nomatch" ] && cp "$here/$id.nomatch" "$work/"
  (cd "$work" && yosys -ql equiv.log "$id.ys" > yosys.out 2>&1)
  local status=ERROR
  if grep -q 'Equivalence successfully proven' "$work/equiv.log"; then
    status=PASS
  elif grep -q "unproven \$equiv cells in 'equiv_status -assert'" "$work/equiv.log"; then
    status=FAIL
  fi
  if [ "$status" = "$expect" ]; then
    echo "$name $status as expected ($((SECONDS - start)) s)"
    return 0
  fi
  echo "$name $status, expected $expect (see $work/equiv.log)"
  return 1
}

# Miter of the original and faulted syndrome unit under whole exit positions.
# EXPECT is PASS for the mutant and FAIL for the control fault.
run_m12() {
  local name=$1 expect=$2 work=$build/$1
  shift 2
  setup "$work" scw_ohp_syn.sv M12
  apply_fault M12 "$work/gate/scw_ohp_syn.sv" "$@" || return 1
  sed -i 's/^module scw_ohp_syn$/module scw_ohp_syn_mutant/' "$work/gate/scw_ohp_syn.sv"
  grep -q '^module scw_ohp_syn_mutant$' "$work/gate/scw_ohp_syn.sv" || { echo "$name: rename failed"; return 1; }
  cp "$here/M12.sby" "$here/m12_miter.sv" "$work/"
  (cd "$work" && sby -f M12.sby > sby.log 2>&1)
  local status
  status=$(awk '{print $1}' "$work/M12/status" 2>/dev/null)
  if [ "$status" = "$expect" ]; then
    echo "$name $status as expected"
    return 0
  fi
  echo "$name ${status:-ERROR}, expected $expect (see $work/sby.log)"
  return 1
}

# Bounded search for a difference of the original and faulted window control.
# M31 is not equivalent, so the search must end in FAIL with a trace.
run_m31() {
  local name=M31 expect=FAIL work=$build/M31
  setup "$work" scw_wctl.sv M31
  apply_fault M31 "$work/gate/scw_wctl.sv" || return 1
  sed -i 's/^module scw_wctl$/module scw_wctl_mutant/' "$work/gate/scw_wctl.sv"
  grep -q '^module scw_wctl_mutant$' "$work/gate/scw_wctl.sv" || { echo "$name: rename failed"; return 1; }
  cp "$here/M31.sby" "$here/m31_miter.sv" "$work/"
  (cd "$work" && sby -f M31.sby > sby.log 2>&1)
  local status
  status=$(awk '{print $1}' "$work/M31/status" 2>/dev/null)
  if [ "$status" = "$expect" ]; then
    echo "$name not equivalent as expected, trace in $work/M31/engine_0/trace.vcd"
    return 0
  fi
  echo "$name ${status:-ERROR}, expected $expect (see $work/sby.log)"
  return 1
}

# Vote under the announce and reached registers of the original and faulted
# deframer. The faulted copy must differ from the original only in the reset
# value of one of them, and the vote must be their only reader, because the
# miter takes the two reset values from the faulted copy and nothing else.
# EXPECT is PASS for the mutant and FAIL for the control fault.
run_m58() {
  local name=$1 expect=$2 work=$build/$1 register count changed announce reached status
  shift 2
  setup "$work" scw_ohp.sv M58
  apply_fault M58 "$work/gate/scw_ohp.sv" "$@" || return 1
  for register in announce reached; do
    count=$(grep -cw "$register" "$work/gold/scw_ohp.sv")
    grep -qE "^ +\.$register +\($register\),$" "$work/gold/scw_ohp.sv" && [ "$count" -eq 4 ] ||
      { echo "$name: $register is read outside the vote"; return 1; }
  done
  changed=$(diff "$work/gold/scw_ohp.sv" "$work/gate/scw_ohp.sv" | grep -c '^[<>]')
  announce=$(grep -oE "^ +announce +<= 1'b[01];$" "$work/gate/scw_ohp.sv" | grep -oE "[01];$" | tr -d ';')
  reached=$(grep -oE "^ +reached +<= 1'b[01];$" "$work/gate/scw_ohp.sv" | grep -oE "[01];$" | tr -d ';')
  [ "$changed" -eq 2 ] && [ "${#announce}" -eq 1 ] && [ "${#reached}" -eq 1 ] &&
    [ "$announce$reached" != 00 ] || { echo "$name: fault is not a reset value of the vote registers"; return 1; }
  cp "$here/m58_miter.sv" "$root/rtl/scw_ohp_vote.sv" "$work/"
  cp "$root/rtl/scw_ohp_vote.sv" "$work/gold/"
  sed -e "s/@ANNOUNCE@/$announce/" -e "s/@REACHED@/$reached/" "$here/M58.sby" > "$work/M58.sby"
  (cd "$work" && sby -f M58.sby > sby.log 2>&1)
  status=$(awk '{print $1}' "$work/M58/status" 2>/dev/null)
  if [ "$status" = "$expect" ]; then
    echo "$name $status as expected"
    return 0
  fi
  echo "$name ${status:-ERROR}, expected $expect (see $work/sby.log)"
  return 1
}

# Digest of all that one proof reads: its row, the RTL and the proof files
digest() {
  local id=$1 file
  file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$table")
  [ -n "$file" ] || { echo none; return; }
  {
    awk -F'\t' -v id="$id" '$1 == id { print $3, $4, $6, $7, $10 }' "$table"
    (cd "$root" && cat rtl/scw_pkg.sv "$file" $(extra_files "$id"))
    cat "$here/prove.sh" "$here/$id".* "$here/m${id#M}_miter.sv" 2> /dev/null
  } | sha256sum | cut -c1-16
}

record() {
  local id=$1 value
  value=$(digest "$id")
  [ -f "$records" ] || printf 'id\tdigest\n' > "$records"
  awk -F'\t' -v id="$id" '$1 != id' "$records" > "$records.new"
  printf '%s\t%s\n' "$id" "$value" >> "$records.new"
  mv "$records.new" "$records"
}

if [ "${1:-}" = --stale ]; then
  shift
  for id in "$@"; do
    recorded=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$records" 2> /dev/null)
    [ "$recorded" = "$(digest "$id")" ] || echo "$id"
  done
  exit 0
fi
ids=${*:-M18 M36 M9 M12 M30 M31 M58 control}

# --------------------------------------------------------------------------
# Proofs
# --------------------------------------------------------------------------
failed=0
for id in $ids; do
  before=$failed
  case $id in
    M18) run_eqy M18 M18 scw_perm.sv PASS || failed=$((failed + 1)) ;;
    M36) run_eqy M36 M36 scw_cnp_msg.sv PASS || failed=$((failed + 1)) ;;
    M9) run_equiv M9 M9 scw_rxalign.sv PASS || failed=$((failed + 1)) ;;
    M30) run_equiv M30 M30 scw_wmem.sv PASS || failed=$((failed + 1)) ;;
    M12)
      run_m12 M12 PASS || failed=$((failed + 1))
      # The same miter must catch a B1 sum that starts inverted
      run_m12 M12_control FAIL "? '0 : acc_b1" "? '1 : acc_b1" || failed=$((failed + 1))
      ;;
    M31) run_m31 || failed=$((failed + 1)) ;;
    M58)
      run_m58 M58 PASS || failed=$((failed + 1))
      # The same miter must catch an announcement left set by the clear
      line=$(grep -n "announce <= 1'b0;" "$root/rtl/scw_ohp.sv" | cut -d: -f1)
      run_m58 M58_control FAIL "announce <= 1'b0;" "announce <= 1'b1;" "$line" || failed=$((failed + 1))
      ;;
    control)
      # The eqy flow must catch column sums that lose their last check
      run_eqy M18_control M18 scw_perm.sv FAIL " < Z;" " < Z - 1;" ||
        failed=$((failed + 1))
      # The equivalence by matched names must catch a satisfied input tied
      # high in segment 1, whose bin logic reads it
      line=$(grep -n "= sat\[i\];" "$root/rtl/scw_wmem.sv" | cut -d: -f1)
      run_equiv M30_control M30 scw_wmem.sv FAIL "= sat[i];" "= 1'b1;" "$line" ||
        failed=$((failed + 1))
      ;;
    *) echo "$id has no proof here"; failed=$((failed + 1)) ;;
  esac
  [ "$failed" -eq "$before" ] && [ "$id" != control ] && record "$id"
done

echo "proofs: $failed failed"
[ "$failed" -eq 0 ]
