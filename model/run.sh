#!/usr/bin/env bash
# Protocol model checks

set -u

root="$(cd "$(dirname "$0")/.." && pwd)"
build_root="${PLM_BUILD:-build}"
[ "${build_root#/}" != "$build_root" ] || build_root="$root/$build_root"
build="$build_root/model_murphi"
threads=2
time_limit=300
fault_limit=120

fail() {
  echo "model: $*"
  echo "TEST FAILED"
  exit 1
}

# Check the tools
for tool in rumur cc timeout sed grep; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool not found, install it before running the model"
done
mkdir -p "$build" || fail "cannot create $build"

# Generate and compile one verifier, the result is left in $build/$name.built
build_one() {
  local name="$1" source="$2"
  rm -f "$build/$name.built"
  if ! rumur --set-capacity 268435456 --pack-state off --threads "$threads" --output "$build/$name.c" "$source" \
      >"$build/$name.gen.log" 2>&1; then
    echo "rumur failed on $name, see $build/$name.gen.log" >"$build/$name.built"
    return
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1; then
    echo "cc failed on $name, see $build/$name.cc.log" >"$build/$name.built"
    return
  fi
  echo ok >"$build/$name.built"
}

# Build a model and its fault variants side by side
build_all() {
  local model="$1" source="$2" faults="$3" fault variant
  echo "model: generating and compiling $model and $faults fault variants"
  build_one "$model" "$source" &
  for fault in $(seq 1 "$faults"); do
    variant="$build/${model}_fault_$fault.m"
    sed -e "s/^  FAULT : 0;/  FAULT : $fault;/" "$source" >"$variant"
    grep -q "^  FAULT : $fault;" "$variant" || fail "cannot set FAULT $fault in $model"
    build_one "${model}_fault_$fault" "$variant" &
  done
  wait
  for name in "$model" $(seq -f "${model}_fault_%g" 1 "$faults"); do
    [ -f "$build/$name.built" ] || fail "no build result for $name"
    [ "$(cat "$build/$name.built")" = ok ] || fail "$(cat "$build/$name.built")"
  done
}

# Run one verifier alone, because its threads spin while they wait
run_one() {
  local name="$1" limit="$2" start=$SECONDS
  echo "model: running $name (limit $limit s)"
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
  run_status=$?
  run_seconds=$((SECONDS - start))
  [ "$run_status" -ne 124 ] || fail "$name timed out after $limit s"
}

# Check a model as specified, then each planted fault
check_model() {
  local model="$1" faults="$2" source="$root/model/$1.m" summary reason fault
  [ -f "$source" ] || fail "missing $source"
  build_all "$model" "$source" "$faults"

  run_one "$model" "$time_limit"
  summary="$(grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired' "$build/$model.log" | tr -s ' ')"
  if [ "$run_status" -ne 0 ] || ! grep -q "No error found" "$build/$model.log"; then
    grep -m 3 -E "failed|error|deadlock|violated" "$build/$model.log"
    fail "$model reports an error, see $build/$model.log"
  fi
  [ -n "$summary" ] || fail "no state count in $build/$model.log"
  echo "model: $model passed in $run_seconds s:$summary"

  for fault in $(seq 1 "$faults"); do
    run_one "${model}_fault_$fault" "$fault_limit"
    if [ "$run_status" -eq 0 ] || ! grep -q "1 error(s) found" "$build/${model}_fault_$fault.log"; then
      fail "$model fault $fault was not caught, see $build/${model}_fault_$fault.log"
    fi
    reason="$(sed -n -e '/error trace for the error/,$p' "$build/${model}_fault_$fault.log" \
      | grep -m 1 -E 'Assertion failed|invariant .* failed|deadlock|liveness' \
      | sed -e 's/^[[:space:]]*//' -e 's#[^ ]*/##')"
    [ -n "$reason" ] || fail "no error reason in $build/${model}_fault_$fault.log"
    echo "model: $model fault $fault caught in $run_seconds s: $reason"
  done
}

check_model decode_pipeline 0
check_model code_switch 12

echo "TEST PASSED"
