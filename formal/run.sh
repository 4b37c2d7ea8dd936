#!/usr/bin/env bash
# ============================================================================
# run.sh : formal proofs, covers and SVA simulation of the properties
# ============================================================================

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
build="$root/build/formal"
cores=${SBR_CORES:-$(nproc)}

rm -rf "$build"
mkdir -p "$build"

for tool in sby yosys bitwuzla yices-smt2 verilator; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    exit 1
  fi
done

# ----------------------------------------------------------------------------
# One task of a proof file
# ----------------------------------------------------------------------------

# Each step writes its report to a file of its own, and the reports are printed
# in order once every step has ended, so side-by-side steps never mix their lines.
sby_task() {
  local job=$1 task=$2 report=$3
  local start log result
  start=$(date +%s)
  log="$build/${job}_$task.log"
  if (cd "$here" && sby -f "$job.sby" -d "$build/${job}_$task" "$task") > "$log" 2>&1; then
    result=PASS
  else
    result=FAIL
  fi
  {
    echo "formal: $job $task $result $(($(date +%s) - start)) s"
    if [ "$result" = FAIL ]; then
      grep -E "summary|ERROR|Error" "$log" | tail -n 20
    fi
  } > "$report"
}

# ----------------------------------------------------------------------------
# The same properties as concurrent SVA under random stimulus
# ----------------------------------------------------------------------------

defines=(+define+SBR_SLOTS=8 +define+SBR_GROUPS=16 +define+SBR_MAX_CHILDREN=4
  +define+SBR_MAX_WINDOW=2 +define+SBR_STREAM_BITS=512)
sources=(rtl/sbr_lint.vlt formal/sbr_formal.vlt rtl/sbr_pkg.sv rtl/sbr_ram_1p.sv
  rtl/sbr_ram_1r1w.sv rtl/sbr_fifo_1r1w.sv rtl/sbr_free_list.sv rtl/sbr_park_dir.sv
  rtl/sbr_group_table.sv rtl/sbr_alloc_lookup.sv rtl/sbr_alloc_decide.sv rtl/sbr_alloc_pool.sv
  rtl/sbr_slot_alloc.sv
  rtl/sbr_fifo.sv rtl/sbr_replay_pick.sv rtl/sbr_tracker_output.sv rtl/sbr_tracker.sv
  formal/sbr_alloc_formal.sv
  formal/sbr_tracker_formal.sv
  formal/sbr_formal_tb.sv)

sva_simulation() {
  local report=$1
  local start log result
  start=$(date +%s)
  if (cd "$root" && verilator --binary --timing --assert -Wall -j 2 --top-module sbr_formal_tb \
    -Mdir "$build/sim" "${defines[@]}" "${sources[@]}") > "$build/sim_build.log" 2>&1; then
    for seed in 1 2; do
      log="$build/sim_seed$seed.log"
      if "$build/sim/Vsbr_formal_tb" +cycles=50000 +seed=$seed > "$log" 2>&1 &&
        ! grep -q "%Error" "$log"; then
        result=PASS
      else
        result=FAIL
        grep -E "%Error|never reached" "$log" | head -n 10
      fi
      echo "formal: simulation seed $seed $result"
    done
  else
    grep -E "%(Error|Warning)" "$build/sim_build.log" | head -n 20
    echo "formal: simulation build FAIL"
  fi > "$report"
  echo "formal: simulation $(($(date +%s) - start)) s" >> "$report"
}

# ----------------------------------------------------------------------------
# Every task of every proof file, and the simulation, side by side
# ----------------------------------------------------------------------------

steps=()
for file in "$here"/*.sby; do
  job=$(basename "$file" .sby)
  tasks=$(cd "$here" && sby --dumptasks "$job.sby")
  if [ -z "$tasks" ]; then
    echo "formal: $job has no task"
    exit 1
  fi
  for task in $tasks; do
    steps+=("$job $task")
  done
done
steps+=("simulation")

echo "formal: ${#steps[@]} steps, $cores at once"
number=0
for step in "${steps[@]}"; do
  number=$((number + 1))
  while [ "$(jobs -rp | wc -l)" -ge "$cores" ]; do
    wait -n
  done
  report=$build/report_$(printf '%02d' "$number").txt
  if [ "$step" = simulation ]; then
    sva_simulation "$report" &
  else
    sby_task $step "$report" &
  fi
done
wait

# A step that left no report did not run, and fails the target like a failing one
status=0
for number in $(seq 1 "${#steps[@]}"); do
  report=$build/report_$(printf '%02d' "$number").txt
  if [ ! -s "$report" ]; then
    echo "formal: ${steps[number - 1]} left no report"
    status=1
    continue
  fi
  cat "$report"
  if grep -q "FAIL" "$report"; then
    status=1
  fi
done

exit $status
