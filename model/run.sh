#!/usr/bin/env bash
# ============================================================================
# run.sh : build and check the rumur models
# ============================================================================
set -u

model_dir=$(cd "$(dirname "$0")" && pwd)
out=$(dirname "$model_dir")/build/model
limit=${MODEL_TIMEOUT:-300}
memory=${MODEL_MEMORY:-3000000}
passed=0
failed=0
selected=("$@")
mkdir -p "$out"

# check NAME MODEL EXPECT [RUMUR_OPTION ...] -- [CONSTANT=VALUE ...]
# EXPECT is "pass", or "fail" for a run that must end in a counterexample
check() {
  local name=$1 model=$2 expect=$3
  shift 3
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
  (ulimit -v "$memory" && timeout "$limit" "$out/$name") > "$out/$name.log" 2>&1
  local status=$?
  local seconds=$((SECONDS - start))
  local states
  states=$(grep -oE '[0-9]+ states' "$out/$name.log" | tail -1)

  if [ "$expect" = pass ] && [ $status -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name: $states in $seconds s"
    return 0
  fi
  if [ "$expect" = fail ] && [ $status -ne 124 ] \
    && grep -qE "^	(invariant|assertion|Assertion).*failed" "$out/$name.log"; then
    echo "PASS $name: counterexample after $states in $seconds s"
    grep -E "^	(invariant|assertion|Assertion).*failed" "$out/$name.log" | head -1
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

child_order="CHILD_ORDER=1 CHILDREN=3 SLOTS=3 QUOTA=3 PACKETS=3 SPAWN_DEPTH=3"
pipeline=(sbr_pipeline pass --pack-state off --deadlock-detection off --)

# pipeline at the RTL's rate, one op every two cycles
run pipeline_commands "${pipeline[@]}"
run pipeline_faults "${pipeline[@]}" PACKETS=3 COMMANDS=0 EXPIRIES=1 ERRORS=1
run pipeline_child_order "${pipeline[@]}" $child_order HDR_SEQS=2 COMMANDS=0 \
  EXPIRIES=1 ERRORS=1
run pipeline_child_abort "${pipeline[@]}" $child_order HDR_SEQS=1

# pipeline at one op per cycle, every bypass in place
run cycle_commands "${pipeline[@]}" ISSUE_GAP=1
run cycle_faults "${pipeline[@]}" ISSUE_GAP=1 PACKETS=3 HDR_SEQS=2 COMMANDS=0 \
  EXPIRIES=1 ERRORS=1
run cycle_child_order "${pipeline[@]}" ISSUE_GAP=1 $child_order HDR_SEQS=1 \
  COMMANDS=0 EXPIRIES=1 ERRORS=1

# one op per cycle with one bypass missing, each must end in a counterexample
missing() {
  local name=$1
  shift
  run "$name" sbr_pipeline fail --pack-state off --deadlock-detection off -- \
    ISSUE_GAP=1 "$@"
}
missing missing_cfg BYPASS_CFG=0
missing missing_state BYPASS_STATE=0
missing missing_used BYPASS_USED=0
missing missing_map BYPASS_MAP=0
missing missing_map_far BYPASS_MAP=1
missing missing_dir BYPASS_DIR=0 $child_order HDR_SEQS=2 COMMANDS=0 EXPIRIES=1 \
  ERRORS=1
missing missing_slot BYPASS_SLOT=0 PACKETS=3 COMMANDS=0 EXPIRIES=1 ERRORS=1

# message model
run protocol_root sbr_protocol pass --pack-state off --
run protocol_inner sbr_protocol pass --pack-state off -- \
  ROOT=0 SKEW=1 AGE=1 ERRORS=0

echo "model: $passed passed, $failed failed"
[ $failed -eq 0 ]
