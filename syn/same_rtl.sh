#!/usr/bin/env bash
# ============================================================================
# same_rtl.sh : compare one unit's elaboration at two revisions
# ============================================================================
#
# Usage: syn/same_rtl.sh unit revision [define...]
#   Exits 0 when the unit elaborates to the same RTLIL at the revision and at
#   HEAD, 1 when it differs, and 2 when either elaboration fails.

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:?unit name}
revision=${2:?revision}
shift 2
defines="$*"
work=$(mktemp -d /tmp/same_rtl.XXXXXX)
export TMPDIR=/tmp

cleanup() {
  git -C "$root" worktree remove --force "$work/old" > /dev/null 2>&1 || true
  git -C "$root" worktree remove --force "$work/new" > /dev/null 2>&1 || true
  rm -rf "$work"
}
trap cleanup EXIT

# Flow variable of one tree, read through its own config.mk
config_var() {
  make -s -C "$1" -f - SBR_ROOT=. DESIGN_NAME="$unit" SBR_DEFINES="$defines" \
    PLATFORM_DIR="$FLOW_HOME/platforms/asap7" print <<EOF
include syn/config.mk
print:
	@echo \$($2)
EOF
}

# The front-end options and the macro blackboxes are those of the flow's
# synthesis preamble
elaborate() {
  local tree=$1 out=$2 blackboxes=""
  for macro in $(config_var "$tree" SBR_MACROS); do
    blackboxes+=" --blackboxed-module $macro"
  done
  (cd "$tree" && yosys -q -l "$out.log" -p "read_liberty -lib -setattr liberty_cell \
    $(config_var "$tree" ADDITIONAL_LIBS); read_slang -D SYNTHESIS --keep-hierarchy \
    --compat=vcs --ignore-assertions --top $unit $(config_var "$tree" VERILOG_DEFINES) \
    $(config_var "$tree" SBR_FILES)$blackboxes; hierarchy -check -top $unit; proc; \
    opt_clean; write_rtlil $out.src.il" > /dev/null) || exit 2

  # Source lines move wherever a shared file grew
  sed '/^ *attribute \\src /d' "$out.src.il" > "$out.il"
}

head=$(git -C "$root" rev-parse --short=7 HEAD)
git -C "$root" worktree add --detach "$work/old" "$revision" > /dev/null 2>&1
git -C "$root" worktree add --detach "$work/new" "$head" > /dev/null 2>&1
elaborate "$work/old" "$work/old.rtl"
elaborate "$work/new" "$work/new.rtl"

if cmp -s "$work/old.rtl.il" "$work/new.rtl.il"; then
  echo "same_rtl: $unit identical at $revision and $head"
else
  echo "same_rtl: $unit differs between $revision and $head"
  exit 1
fi
