#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# Usage: run.sh [ID...]   (every row when no ID is given)
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

table=dv/mutants/table.tsv
waivers=dv/mutants/waivers.tsv
work=$root/build/mutants
results=$work/results.tsv
row_limit=${SBR_MUTANT_TIMEOUT:-2400}
mkdir -p "$work"

# ----------------------------------------------------------------------------
# Rows in parallel, sized by cores and by free memory
# ----------------------------------------------------------------------------

# A small-build compile of the top level peaks below 0.5 GB at these
# optimization levels; 1.5 GB per row leaves room for the simulator.
cores=$(nproc)
memory_kb=$(awk '/^MemAvailable:/ {print $2}' /proc/meminfo)
by_memory=$((memory_kb / 1572864))
jobs=${SBR_MUTANT_JOBS:-$((cores < by_memory ? cores : by_memory))}
[ "$jobs" -lt 1 ] && jobs=1

waived=$(awk -F'\t' 'NR > 1 && NF {print $1}' "$waivers")
if [ "$(printf '%s\n' $waived | grep -c .)" -gt 2 ]; then
  echo "mutants: more than two waivers"
  exit 1
fi

# ----------------------------------------------------------------------------
# One row
# ----------------------------------------------------------------------------

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  local log=$copy.log
  local start result
  start=$(date +%s)
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy"/

  # A drawn line that moved is found by its exact text, nearest the number
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    line=$(grep -nxF -- "$old" "$copy/$file" 2> /dev/null | cut -d: -f1 |
      awk -v want="$line" '{d = $1 - want; if (d < 0) d = -d; if (best == "" || d < bd) {best = $1; bd = d}}
                           END {print best}')
  fi
  if [ -z "$line" ]; then
    finish_row "$id" "$file" gone "$start"
    return
  fi
  python3 - "$copy/$file" "$line" "$new" << 'PY'
import sys
path, line, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
text = open(path).read().split("\n")
text[line - 1] = new
open(path, "w").write("\n".join(text))
PY

  # A mutant that Verilator rejects is a build error, never a kill
  if ! (cd "$copy" && verilator --lint-only -Wno-fatal rtl/sbr_lint.vlt \
    +define+SBR_STREAM_BITS=512 +define+SBR_SLOTS=64 +define+SBR_GROUPS=16 \
    +define+SBR_MAX_CHILDREN=4 -f rtl/sbr.f --top-module sbr_top) > "$log" 2>&1; then
    finish_row "$id" "$file:$line" build-error "$start"
    return
  fi

  result=$(run_test "$copy" "$test" "$log")
  if [ "$result" = survived ] && printf '%s\n' $waived | grep -qx "$id"; then
    result=waived
  elif [ "$result" = killed ] && printf '%s\n' $waived | grep -qx "$id"; then
    result=killed-but-waived
  fi
  finish_row "$id" "$file:$line" "$result" "$start"
}

# Result of one test on a copy: survived when it passes, killed when a check fails.
# Further arguments go to top_row.py.
run_test() {
  local copy=$1 test=$2 log=$3
  local top_args=("${@:4}")
  local result status
  case $test in
    dv/mutants/equiv.sh*)
      # The proof reads the row itself and works on the unchanged tree
      timeout "$row_limit" bash $test >> "$log" 2>&1
      status=$?
      case $status in
        0) result=equivalent ;;
        124) result=timeout ;;
        *) result=unresolved ;;
      esac
      ;;
    *.sby)
      local sby_dir sby_file sby_work
      sby_dir=$(dirname "$copy/$test")
      sby_file=$(basename "$test")
      sby_work=$copy/sby_${sby_file%.sby}
      (cd "$sby_dir" && timeout "$row_limit" sby -f "$sby_file" -d "$sby_work" bmc) >> "$log" 2>&1
      status=$?
      case $status:$(cat "$sby_work/status" 2> /dev/null | cut -d' ' -f1) in
        *:FAIL) result=killed ;;
        0:PASS) result=survived ;;
        124:*) result=timeout ;;
        *) result=not-run ;;
      esac
      ;;
    dv/tests_top/*)
      local module=${test#dv/tests_top/}
      local filter=
      case $module in *::*) filter=${module#*::} ;; esac
      module=${module%%::*}
      module=${module%.py}
      timeout "$row_limit" python3 dv/mutants/top_row.py "$copy" "$module" $filter "${top_args[@]}" >> "$log" 2>&1
      result=$(outcome $?)
      ;;
    dv/unit/*)
      local target=${test%%::*}
      local select=()
      case $test in *::*) select=(-k "${test#*::}") ;; esac
      (cd "$copy" && timeout "$row_limit" python3 -m pytest -x -q -p no:cacheprovider "$target" "${select[@]}") >> "$log" 2>&1
      result=$(outcome $?)
      ;;
    *)
      echo "unknown test $test" >> "$log"
      result=not-run
      ;;
  esac
  echo "$result"
}

# Exit status of a simulation run: 1 is a failing check
outcome() {
  case $1 in
    0) echo survived ;;
    1) echo killed ;;
    124) echo timeout ;;
    *) echo not-run ;;
  esac
}

finish_row() {
  local seconds=$(($(date +%s) - $4))
  printf '%s\t%s\t%s\t%s\n' "$1" "$2" "$3" "$seconds" >> "$results"
  printf 'mutants: %s %s %s %d s\n' "$1" "$2" "$3" "$seconds"
}

# ----------------------------------------------------------------------------
# Selected rows
# ----------------------------------------------------------------------------

# Top-level rows take longest, so they start first
ordered=$(awk -F'\t' 'NR > 1 && NF && $6 ~ /^dv\/tests_top\//' "$table"
  awk -F'\t' 'NR > 1 && NF && $6 !~ /^dv\/tests_top\//' "$table")
if [ $# -gt 0 ]; then
  ordered=$(printf '%s\n' "$ordered" | awk -F'\t' -v ids="$*" 'BEGIN {split(ids, list, " "); for (i in list) want[list[i]]}
                                                               $1 in want')
fi
selected=$(printf '%s\n' "$ordered" | grep -c .)
if [ "$selected" -eq 0 ] || { [ $# -gt 0 ] && [ "$selected" -ne $# ]; }; then
  echo "mutants: $selected rows matched"
  exit 1
fi

# ----------------------------------------------------------------------------
# Baseline: each test of the selected rows on the unchanged tree
# ----------------------------------------------------------------------------

# A test that fails on the product would count every row on it as killed, so no
# row runs unless each test passes here first. An eqy proof compares against the
# unchanged tree itself and has no baseline.
base=$work/baseline
baselines=$work/baseline.tsv
rm -rf "$base"
mkdir -p "$base"
cp -r rtl dv "$base"/
: > "$baselines"
tests=$(printf '%s\n' "$ordered" | cut -f6 | grep -v '^dv/mutants/equiv\.sh' | sort -u)
top_tests=$(grep '^dv/tests_top/' <<< "$tests")
other_tests=$(grep -v '^dv/tests_top/' <<< "$tests")

base_test() {
  local test=$1 log
  log=$base/$(tr -c 'A-Za-z0-9.\n' _ <<< "${test#dv/}").log
  local result
  result=$(run_test "$base" "$test" "$log" "${@:2}")
  case $result in
    survived) result=pass ;;
    killed) result=failed ;;
    timeout) result="timed out" ;;
    *) result="did not run" ;;
  esac
  printf '%s\t%s\t%s\n' "$test" "$result" "$log" >> "$baselines"
  printf 'mutants: baseline %s %s\n' "$test" "$result"
}

echo "mutants: baseline of $(grep -c . <<< "$tests") tests on $cores cores"
begin=$(date +%s)

# Unit tests and proofs one at a time, because the tests of one unit folder share a build
(
  while read -r test; do
    [ -n "$test" ] && base_test "$test"
  done <<< "$other_tests"
) &

# One unchanged small build, then its tests side by side
if [ -n "$top_tests" ]; then
  if timeout "$row_limit" python3 dv/mutants/top_row.py "$base" --jobs "$jobs" > "$base/build.log" 2>&1; then
    while read -r test; do
      while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
        wait -n
      done
      base_test "$test" --run "$(tr -c 'A-Za-z0-9\n' _ <<< "${test#dv/tests_top/}")" --prebuilt &
    done <<< "$top_tests"
  else
    printf '%s\t%s\t%s\n' "the small build" "did not build" "$base/build.log" >> "$baselines"
  fi
fi
wait

ran=$(grep -c . "$baselines")
echo "mutants: baseline in $(($(date +%s) - begin)) s"
if [ "$ran" -ne "$(grep -c . <<< "$tests")" ] || awk -F'\t' '$2 != "pass" {bad = 1} END {exit !bad}' "$baselines"; then
  awk -F'\t' '$2 != "pass" {printf "mutants: FAIL: %s %s on the unchanged tree, see %s\n", $1, $2, $3}' "$baselines"
  echo "mutants: FAIL: $ran of $(grep -c . <<< "$tests") baseline tests recorded, and no row was run"
  exit 1
fi

# ----------------------------------------------------------------------------
# Every selected row
# ----------------------------------------------------------------------------

printf 'id\tline\tresult\tseconds\n' > "$results"
echo "mutants: $jobs rows at once on $cores cores"
begin=$(date +%s)
while IFS=$'\t' read -r id file line old new test; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_row "$id" "$file" "$line" "$old" "$new" "$test" &
done <<< "$ordered"
wait

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

echo "mutants: $selected rows in $(($(date +%s) - begin)) s"
awk -F'\t' 'NR > 1 {count[$3]++} END {for (r in count) printf "mutants: %-18s %d\n", r, count[r]}' "$results" | sort
open=$(awk -F'\t' 'NR > 1 && $3 != "killed" && $3 != "equivalent" && $3 != "waived"' "$results" | wc -l)
[ "$open" -eq 0 ]
