#!/usr/bin/env bash
# ============================================================================
# split_equiv.sh : prove a unit equal to its own earlier revision
# ============================================================================
#
# Usage: syn/split_equiv.sh unit revision [define=value...]
#   Flattens the unit as the work tree has it and as the revision had it, and
#   proves the two equivalent with eqy. Registers that moved into a submodule
#   are matched by their name below the instance (u_name.reg to reg).
#   SBR_EQUIV_MATCH    file of further [match *] lines, for registers renamed
#   SBR_EQUIV_NOMATCH  file of nomatch lines, read before the name match, for
#                      nets that must not become partition cuts
#   SBR_EQUIV_JOBS     eqy jobs (default 2)

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
unit=${1:?unit name}
revision=${2:?revision}
shift 2
sizes=("$@")
[ ${#sizes[@]} -eq 0 ] && sizes=(SBR_SLOTS=64 SBR_GROUPS=16 SBR_MAX_CHILDREN=4 SBR_STREAM_BITS=512)
defines="-D SYNTHESIS $(printf -- '-D %s ' "${sizes[@]}")"
work=${SBR_EQUIV_WORK:-$root/build/split_equiv/$unit}
export TMPDIR=/tmp

rm -rf "$work"
mkdir -p "$work"
git -C "$root" archive "$revision" rtl | tar -x -C "$work"
mv "$work/rtl" "$work/gold"

# Source list of one tree, from its own sbr.f
files() {
  sed -e '/^\/\//d' -e '/^$/d' -e "s#^rtl/#$1/#" "$1/sbr.f" | tr '\n' ' '
}

# Only one name is kept per net, because eqy takes a parent wire and the
# submodule port on it as two separate partition inputs. Clock and reset pins
# below the top are left unmatched: eqy chains matched aliases of one net in
# an order that can differ between the two designs, which fails partitions
# that are equal.
cat > "$work/$unit.eqy" << CFG
[gold]
read_slang $defines $(files "$work/gold") --top $unit
prep -flatten -top $unit
memory_map
opt_clean -purge

[gate]
read_slang $defines $(files "$root/rtl") --top $unit
prep -flatten -top $unit
memory_map
opt_clean -purge

[match *]
gold-nomatch /^u_[a-z0-9_.]+\\.(clk|rst_n)$/
gate-nomatch /^u_[a-z0-9_.]+\\.(clk|rst_n)$/
$(cat "${SBR_EQUIV_NOMATCH:-/dev/null}")
final-gold-match *
gate-match /^u_[a-z0-9_]+\\.(.+)$/ \\1
$(cat "${SBR_EQUIV_MATCH:-/dev/null}")

[strategy sat]
use sat
depth 2
CFG

start=$(date +%s)
status=0
(cd "$work" && eqy -f -j "${SBR_EQUIV_JOBS:-2}" -d run "$unit.eqy") > "$work/eqy.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
if [ $status -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "split_equiv: $unit equivalent to $revision ($seconds s)"
  exit 0
fi
grep -E "ERROR|Failed to prove|unproven|Error" "$work/eqy.log" | tail -n 10
echo "split_equiv: $unit not proved equivalent to $revision ($seconds s, log $work/eqy.log)"
exit 1
