#!/usr/bin/env bash
# ============================================================================
# run.sh : build and check the rumur models
# ============================================================================
set -u

model_dir=$(cd "$(dirname "$0")" && pwd)
out=$(dirname "$model_dir")/build/model
limit=${MODEL_TIMEOUT:-300}
passed=0
failed=0
selected=("$@")
mkdir -p "$out"

# check NAME MODEL [RUMUR_OPTION ...] -- [CONSTANT=VALUE ...]
check() {
  local name=$1 model=$2
  shift 2
  local options=()
  while [ "$1" != "--" ]; do
    options+=("$1")
    shift
  done
  shift

  # constants of the variant
  local src=$out/$name.m
  cp "$model_dir/$model.m" "$src"
  local pair key value
  for pair in "$@"; do
    key=${pair%%=*}
    value=${pair#*=}
    sed -i -E "s/^(  $key +: )[0-9]+;/\1$value;/" "$src"
    if ! grep -qE "^  $key +: $value;" "$src"; then
      echo "FAIL $name: no constant $key in $model.m"
      return 1
    fi
  done

  # generate, compile, run
  rumur --quiet --threads 2 "${options[@]}" --output "$out/$name.c" "$src" \
    && cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread \
    || { echo "FAIL $name: build"; return 1; }
  local start=$SECONDS
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  local status=$?
  local seconds=$((SECONDS - start))
  local states
  states=$(grep -oE '[0-9]+ states' "$out/$name.log" | tail -1)

  if [ $status -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name: $states in $seconds s"
    return 0
  fi
  if [ $status -eq 124 ]; then
    echo "FAIL $name: no result within $limit s"
  else
    echo "FAIL $name: see $out/$name.log"
    grep -E "failed|violated|not hit|undefined|error\(s\)" "$out/$name.log" | head -5
  fi
  return 1
}

# run NAME ... : every run, or only those named on the command line
run() {
  if [ ${#selected[@]} -gt 0 ] && [[ " ${selected[*]} " != *" $1 "* ]]; then
    return
  fi
  if check "$@"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
}

run protocol_root sbr_protocol --pack-state off --
run protocol_inner sbr_protocol --pack-state off -- \
  ROOT=0 SKEW=1 AGE=1 ERRORS=0
run pipeline_commands sbr_pipeline --pack-state off --deadlock-detection off --
run pipeline_faults sbr_pipeline --pack-state off --deadlock-detection off -- \
  PACKETS=3 COMMANDS=0 EXPIRIES=1 ERRORS=1
run pipeline_child_order sbr_pipeline --pack-state off --deadlock-detection off -- \
  CHILD_ORDER=1 CHILDREN=3 SLOTS=3 QUOTA=3 PACKETS=3 HDR_SEQS=2 SPAWN_DEPTH=3 \
  COMMANDS=0 EXPIRIES=1 ERRORS=1
run pipeline_child_abort sbr_pipeline --pack-state off --deadlock-detection off -- \
  CHILD_ORDER=1 CHILDREN=3 SLOTS=3 QUOTA=3 PACKETS=3 HDR_SEQS=1 SPAWN_DEPTH=3

echo "model: $passed passed, $failed failed"
[ $failed -eq 0 ]
