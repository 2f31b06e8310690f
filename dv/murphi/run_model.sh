#!/usr/bin/env bash
# ============================================================================
# run_model.sh : build and run one Murphi model configuration
# ============================================================================

set -euo pipefail

# Model, tag, constant overrides and the error the run must stop on. With no
# expected error the run passes only when the verifier finds none.
model=$1
tag=$2
overrides=${3:-}
expected=${4:-}
build=${BUILD:?BUILD is not set}
threads=${THREADS:-2}
limit=${LIMIT:-300}
here=$(cd "$(dirname "$0")" && pwd)

# Tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL $model/$tag: $tool is not installed (Murphi models need the Debian package rumur)"
    exit 1
  fi
done

# Configuration
mkdir -p "$build"
source_file=$build/$model-$tag.m
cp "$here/$model.m" "$source_file"
for pair in ${overrides//,/ }; do
  name=${pair%%=*}
  value=${pair#*=}
  if ! grep -Eq "^  $name +: " "$source_file"; then
    echo "FAIL $model/$tag: no constant $name in $model.m"
    exit 1
  fi
  sed -i -E "s/^(  $name +: ).*;/\1$value;/" "$source_file"
done

# Build
rumur --quiet --threads "$threads" --counterexample-trace full \
  --output "$build/$model-$tag.c" "$source_file"
cc -O2 -mcx16 -o "$build/$model-$tag" "$build/$model-$tag.c" -lpthread

# Run
log=$build/$model-$tag.log
start=$(date +%s)
status=0
timeout "$limit" "$build/$model-$tag" > "$log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
states=$(grep -Eo '^\s*[0-9]+ states' "$log" | tail -1 | tr -dc '0-9' || true)
found=$(grep -A2 'error trace for the error' "$log" | tail -1 | sed -E 's/^\s+//' || true)
if [ -z "$found" ]; then
  found=$(grep -Eo '(liveness|cover) .*(violated|not hit).*' "$log" | head -1 || true)
fi

# Verdict
summary="$model/$tag: ${states:-?} states, ${seconds} s"
if [ "$status" -eq 124 ]; then
  echo "FAIL $summary, stopped at the limit of $limit s"
  exit 1
fi
if [ -z "$expected" ]; then
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$log"; then
    echo "PASS $summary, no error"
    exit 0
  fi
  echo "FAIL $summary: ${found:-verifier exit status $status}"
  exit 1
fi
if [ "$status" -ne 0 ] && [[ "$found" == *"$expected"* ]]; then
  echo "PASS $summary, fails as expected: $expected"
  exit 0
fi
echo "FAIL $summary: expected \"$expected\", got \"${found:-no error}\""
exit 1
