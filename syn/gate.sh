#!/usr/bin/env bash
# ============================================================================
# gate.sh : synthesized sbr_top simulated at gate level
# ============================================================================
#
# Usage: syn/gate.sh
#   SBR_DEFINES  build sizes (default the smallest build)
#   WORK_HOME    flow work folder (default build/gate)
#   NUM_CORES    cores for the flow (default 2)

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=${WORK_HOME:-$root/build/gate}
export SBR_DEFINES=${SBR_DEFINES:-SBR_STREAM_BITS=512 SBR_SLOTS=64 SBR_GROUPS=16 SBR_MAX_CHILDREN=4}

# Yosys's abc hangs with a long TMPDIR
export TMPDIR=/tmp

# Synthesis of the whole engine
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" \
  DESIGN_NAME=sbr_top \
  WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-2}" \
  synth

# Reset from X and one main-path test
python3 "$root/dv/gate/run.py" "$work/results/asap7/sbr_top/base/1_2_yosys.v" \
  --build-dir "$work/sim"
