#!/usr/bin/env bash
# Decode pipeline model check

set -u

root="$(cd "$(dirname "$0")/.." && pwd)"
model="$root/model/decode_pipeline.m"
build="$root/build/model_murphi"
time_limit=300
fault_limit=120
fault_count=6

fail() {
  echo "model: $*"
  echo "TEST FAILED"
  exit 1
}

# Check the tools
for tool in rumur cc timeout sed; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool not found, install it before running the model"
done
[ -f "$model" ] || fail "missing $model"
mkdir -p "$build" || fail "cannot create $build"

# Generate, compile and run one verifier, its exit code is kept in run_status
check() {
  local name="$1" source="$2" limit="$3"
  echo "model: generating $name"
  rumur --set-capacity 268435456 --pack-state off --output "$build/$name.c" "$source" \
    >"$build/$name.gen.log" 2>&1 || fail "rumur failed on $name, see build/model_murphi/$name.gen.log"
  echo "model: compiling $name"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
    >"$build/$name.cc.log" 2>&1 || fail "cc failed on $name, see build/model_murphi/$name.cc.log"
  echo "model: running $name (limit $limit s)"
  local start=$SECONDS
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
  run_status=$?
  run_seconds=$((SECONDS - start))
  [ "$run_status" -ne 124 ] || fail "$name timed out after $limit s"
}

# Check the protocol as specified
check decode_pipeline "$model" "$time_limit"
summary="$(grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired' "$build/decode_pipeline.log" | tr -s ' ')"
if [ "$run_status" -ne 0 ] || ! grep -q "No error found" "$build/decode_pipeline.log"; then
  grep -m 3 -E "failed|error|deadlock" "$build/decode_pipeline.log"
  fail "decode_pipeline reports an error, see build/model_murphi/decode_pipeline.log"
fi
[ -n "$summary" ] || fail "no state count in build/model_murphi/decode_pipeline.log"
echo "model: decode_pipeline passed in $run_seconds s:$summary"

# Remove one rule at a time, each must be caught
for fault in $(seq 1 "$fault_count"); do
  variant="$build/fault_$fault.m"
  sed -e "s/^  FAULT : 0;/  FAULT : $fault;/" "$model" >"$variant"
  grep -q "^  FAULT : $fault;" "$variant" || fail "cannot set FAULT $fault"
  check "fault_$fault" "$variant" "$fault_limit"
  if [ "$run_status" -eq 0 ] || ! grep -q "1 error(s) found" "$build/fault_$fault.log"; then
    fail "fault $fault was not caught, see build/model_murphi/fault_$fault.log"
  fi
  reason="$(grep -m 1 -E "Assertion failed|invariant .* failed" "$build/fault_$fault.log" | sed -e 's/^[[:space:]]*//')"
  echo "model: fault $fault caught in $run_seconds s: $reason"
done

echo "TEST PASSED"
