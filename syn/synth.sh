#!/usr/bin/env bash
# ============================================================================
# synth.sh : ORFS synthesis with a slow-corner timing check
# ============================================================================
#
# Usage: syn/synth.sh [top]
#   SBR_DEFINES  build sizes, for example "SBR_SLOTS=128 SBR_GROUPS=128"
#   SBR_UNIT_IO  1 sets every port budget to zero (unit runs)
#   SBR_FILES    source list relative to the repository (default syn/sbr_syn.f)
#   SYNTH_BUILD  one (default), or dual for two streams (adds SBR_STREAMS=2)
#   WORK_HOME    flow work folder (default build/synth, build/synth_dual for dual)
#   NUM_CORES    cores for the flow (default 2)

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${1:-sbr_top}

# Build
case "${SYNTH_BUILD:-one}" in
  one)
    work=${WORK_HOME:-$root/build/synth}
    ;;
  dual)
    export SBR_DEFINES="${SBR_DEFINES:+$SBR_DEFINES }SBR_STREAMS=2"
    work=${WORK_HOME:-$root/build/synth_dual}
    ;;
  *)
    echo "synth: SYNTH_BUILD must be one or dual, not ${SYNTH_BUILD}"
    exit 1
    ;;
esac

flow=(make -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk"
  DESIGN_NAME="$top"
  WORK_HOME="$work"
  NUM_CORES="${NUM_CORES:-2}")
if [[ -n "${SBR_FILES:-}" ]]; then
  flow+=(SBR_FILES="$SBR_FILES")
fi

# Yosys's abc hangs with a long TMPDIR
export TMPDIR=/tmp

# Synthesis and timing
"${flow[@]}" synth
report="$work/reports/asap7/$top/base/synth_timing.rpt"
rm -f "$report"
"${flow[@]}" run RUN_SCRIPT="$root/syn/synth_timing.tcl" RUN_LOG_NAME_STEM=synth_timing

# Verdict
slack=$(sed -nE 's/^worst setup slack (-?[0-9]+(\.[0-9]+)?) ps$/\1/p' "$report" 2>/dev/null || true)
if [[ -z "$slack" ]]; then
  echo "synth: no worst slack found in $report"
  exit 1
fi
if awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
  echo "synth: $top fails timing at the slow corner (worst slack $slack ps)"
  exit 1
fi
echo "synth: $top meets timing at the slow corner (worst slack $slack ps)"
