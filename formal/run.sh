#!/usr/bin/env bash
# ============================================================================
# run.sh : formal proofs, covers and SVA simulation of the properties
# ============================================================================

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
build="$root/build/formal"
status=0

mkdir -p "$build"

for tool in sby yosys bitwuzla yices-smt2 verilator; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    exit 1
  fi
done

# ----------------------------------------------------------------------------
# Every task of every proof file
# ----------------------------------------------------------------------------

for file in "$here"/*.sby; do
  job=$(basename "$file" .sby)
  for task in $(cd "$here" && sby --dumptasks "$job.sby"); do
    start=$(date +%s)
    log="$build/${job}_$task.log"
    if (cd "$here" && sby -f "$job.sby" -d "$build/${job}_$task" "$task") > "$log" 2>&1; then
      result=PASS
    else
      result=FAIL
      status=1
    fi
    echo "formal: $job $task $result $(($(date +%s) - start)) s"
    if [ "$result" = FAIL ]; then
      grep -E "summary|ERROR|Error" "$log" | tail -n 20
    fi
  done
done

# ----------------------------------------------------------------------------
# The same properties as concurrent SVA under random stimulus
# ----------------------------------------------------------------------------

defines=(+define+SBR_SLOTS=8 +define+SBR_GROUPS=16 +define+SBR_MAX_CHILDREN=4
  +define+SBR_MAX_WINDOW=2 +define+SBR_STREAM_BITS=512)
sources=(rtl/sbr_lint.vlt formal/sbr_formal.vlt rtl/sbr_pkg.sv rtl/sbr_ram_1p.sv
  rtl/sbr_ram_1r1w.sv rtl/sbr_fifo_1r1w.sv rtl/sbr_free_list.sv rtl/sbr_park_dir.sv
  rtl/sbr_group_table.sv rtl/sbr_alloc_lookup.sv rtl/sbr_alloc_decide.sv rtl/sbr_alloc_pool.sv
  rtl/sbr_slot_alloc.sv
  rtl/sbr_replay_pick.sv rtl/sbr_tracker_output.sv rtl/sbr_tracker.sv formal/sbr_alloc_formal.sv
  formal/sbr_tracker_formal.sv
  formal/sbr_formal_tb.sv)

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
      status=1
      grep -E "%Error|never reached" "$log" | head -n 10
    fi
    echo "formal: simulation seed $seed $result"
  done
else
  status=1
  grep -E "%(Error|Warning)" "$build/sim_build.log" | head -n 20
  echo "formal: simulation build FAIL"
fi
echo "formal: simulation $(($(date +%s) - start)) s"

exit $status
