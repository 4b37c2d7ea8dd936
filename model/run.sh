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
# EXPECT is "pass", or the property that the run must violate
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
  if [ "$expect" != pass ] && [ $status -ne 124 ] \
    && { grep -qF "\"$expect\" failed" "$out/$name.log" \
      || grep -qF ": $expect" "$out/$name.log"; }; then
    echo "PASS $name: counterexample \"$expect\" after $states in $seconds s"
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
run cycle_faults "${pipeline[@]}" ISSUE_GAP=1 PACKETS=3 COMMANDS=0 EXPIRIES=1 \
  ERRORS=1
run cycle_child_order "${pipeline[@]}" ISSUE_GAP=1 $child_order HDR_SEQS=1 \
  COMMANDS=0 EXPIRIES=1 ERRORS=1
run cycle_child_abort "${pipeline[@]}" ISSUE_GAP=1 $child_order HDR_SEQS=1

# one op per cycle with one bypass missing, each must fail as listed
missing() {
  local name=$1 expect=$2
  shift 2
  run "$name" sbr_pipeline "$expect" --pack-state off --deadlock-detection off -- \
    ISSUE_GAP=1 "$@"
}
epoch="an owned slot belongs to its group's active epoch"
owner="every slot has exactly one owner (free list, quarantine, map copy, directory entry, replay or drain FIFO), the used count of a group counts its owned copies, parked entries and replayed slots, and a slot taken for parking has exactly one parking owner"
missing missing_cfg "$epoch" BYPASS_CFG=0
missing missing_state "$epoch" BYPASS_STATE=0
missing missing_used "$epoch" BYPASS_USED=0
missing missing_map "$owner" BYPASS_MAP=0
missing missing_map_far "group created over a used map" BYPASS_MAP=1
missing missing_dir "$owner" BYPASS_DIR=0 $child_order HDR_SEQS=2 COMMANDS=0 \
  EXPIRIES=1 ERRORS=1
missing missing_slot "a slot-state row is written over the write of the op ahead" \
  BYPASS_SLOT=0 PACKETS=3 COMMANDS=0 EXPIRIES=1 ERRORS=1

# message model
run protocol_root sbr_protocol pass --pack-state off --
run protocol_inner sbr_protocol pass --pack-state off -- \
  ROOT=0 SKEW=1 AGE=1 ERRORS=0

echo "model: $passed passed, $failed failed"
[ $failed -eq 0 ]
