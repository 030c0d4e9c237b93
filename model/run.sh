#!/usr/bin/env bash
# Protocol model checks

set -u

root="$(cd "$(dirname "$0")/.." && pwd)"
build_root="${PLM_BUILD:-build}"
[ "${build_root#/}" != "$build_root" ] || build_root="$root/$build_root"
build="$build_root/model_murphi"
threads=2
build_jobs=2
time_limit=300
fault_limit=120

fail() {
  echo "model: $*"
  echo "TEST FAILED"
  exit 1
}

# Check the tools
for tool in rumur cc timeout sed grep patch; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool not found, install it before running the model"
done
mkdir -p "$build" || fail "cannot create $build"

# Wait for a free build slot
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$build_jobs" ]; do
    wait -n
  done
}

# Generate and compile one verifier, the result is left in $build/$name.built
build_one() {
  local name="$1" source="$2" build_threads="$3"
  rm -f "$build/$name.built"
  if ! rumur --set-capacity 268435456 --pack-state off --threads "$build_threads" --output "$build/$name.c" \
      "$source" >"$build/$name.gen.log" 2>&1; then
    echo "rumur failed on $name, see $build/$name.gen.log" >"$build/$name.built"
    return
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1; then
    echo "cc failed on $name, see $build/$name.cc.log" >"$build/$name.built"
    return
  fi
  echo ok >"$build/$name.built"
}

built() {
  local name="$1"
  [ -f "$build/$name.built" ] || fail "no build result for $name"
  [ "$(cat "$build/$name.built")" = ok ] || fail "$(cat "$build/$name.built")"
}

# Build a model and its FAULT variants
build_all() {
  local model="$1" source="$2" faults="$3" fault variant
  echo "model: generating and compiling $model and $faults fault variants"
  build_one "$model" "$source" "$threads" &
  for fault in $(seq 1 "$faults"); do
    variant="$build/${model}_fault_$fault.m"
    sed -e "s/^  FAULT : 0;/  FAULT : $fault;/" "$source" >"$variant"
    grep -q "^  FAULT : $fault;" "$variant" || fail "cannot set FAULT $fault in $model"
    throttle
    build_one "${model}_fault_$fault" "$variant" "$threads" &
  done
  wait
  built "$model"
  for fault in $(seq 1 "$faults"); do
    built "${model}_fault_$fault"
  done
}

# Build one verifier per planted fault from a patched copy of the model
# A fault verifier runs on one thread, so it reports the same counterexample every time.
build_patched() {
  local model="$1" patch name
  for patch in "$root/model/faults/${model}_"*.patch; do
    name="$(basename "$patch" .patch)"
    rm -f "$build/$name.built"
    if ! patch --fuzz=0 --silent --output="$build/$name.m" "$root/model/$model.m" "$patch" \
        >"$build/$name.patch.log" 2>&1; then
      echo "$patch does not apply to model/$model.m, see $build/$name.patch.log" >"$build/$name.built"
      continue
    fi
    throttle
    build_one "$name" "$build/$name.m" 1 &
  done
  wait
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

# Fail unless the verifier found exactly one error, and name the check that fired
caught() {
  local name="$1"
  if [ "$run_status" -eq 0 ] || ! grep -q "1 error(s) found" "$build/$name.log"; then
    fail "$name was not caught, see $build/$name.log"
  fi
  reason="$(grep -m 1 -E '^[[:space:]]*(Assertion failed|invariant .* failed|liveness property .* violated|deadlock)' \
    "$build/$name.log" | sed -e 's/^[[:space:]]*//' -e 's#[^ ]*/##' -e 's/:$//')"
  [ -n "$reason" ] || fail "no error reason in $build/$name.log"
}

# Check a model as specified, then each FAULT variant and each planted fault
check_model() {
  local model="$1" faults="$2" source="$root/model/$1.m" summary fault patch name expected
  [ -f "$source" ] || fail "missing $source"
  build_all "$model" "$source" "$faults"

  # Build the patched copies while the model runs
  local patched=false patched_job=""
  if compgen -G "$root/model/faults/${model}_*.patch" >/dev/null; then
    patched=true
    echo "model: patching and compiling the planted faults of $model"
    build_patched "$model" >"$build/${model}_faults.log" 2>&1 &
    patched_job=$!
  fi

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
    caught "${model}_fault_$fault"
    echo "model: $model fault $fault caught in $run_seconds s: $reason"
  done

  "$patched" || return 0
  wait "$patched_job" || fail "cannot build the planted faults of $model, see $build/${model}_faults.log"
  for patch in "$root/model/faults/${model}_"*.patch; do
    name="$(basename "$patch" .patch)"
    built "$name"
    expected="$(sed -n -e 's/^Expect: //p' "$patch")"
    [ -n "$expected" ] || fail "no Expect line in $patch"

    # Some faults are found only by the liveness proof over the whole state space
    run_one "$name" "$time_limit"
    caught "$name"
    grep -q -F -- "$expected" <<<"$reason" || fail "$name tripped '$reason', not '$expected'"
    summary="$(grep -E '^[[:space:]]+[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tr -s ' ')"
    echo "model: $name caught in $run_seconds s: $reason,$summary"
  done
}

check_model decode_pipeline 0
check_model code_switch 12

echo "TEST PASSED"
