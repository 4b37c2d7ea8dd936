#!/usr/bin/env bash
# ============================================================================
# equiv.sh : prove a mutant equivalent with eqy
# ============================================================================
# Usage: equiv.sh ID module TOP [DEFINE=VALUE...]
#        equiv.sh ID function NAME WIDTH=VALUE...
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)

id=$1
mode=$2
work=$root/build/equiv/$id
rm -rf "$work"
mkdir -p "$work"

# ----------------------------------------------------------------------------
# Mutated copy of the row's file
# ----------------------------------------------------------------------------

IFS=$'\t' read -r _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/table.tsv)
drawn=$line
line=$(grep -nxF -- "$old" "$file" | cut -d: -f1 |
  awk -v want="$drawn" '{d = $1 - want; if (d < 0) d = -d; if (best == "" || d < bd) {best = $1; bd = d}}
                        END {print best}')
if [ -z "$line" ]; then
  echo "$id: line $file:$drawn is gone"
  exit 1
fi
python3 - "$file" "$line" "$new" "$work/gate.sv" <<'PY'
import sys
path, line, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split("\n")
text[line - 1] = new
open(out, "w").write("\n".join(text))
PY

run_eqy() {
  local name=$1
  (cd "$work" && eqy -f -j "${SBR_EQUIV_JOBS:-2}" -d "$name" "$name.eqy") > "$work/$name.log" 2>&1
  local status=$?
  grep -E "^EQY .*(Successfully proved|Failed to prove|DONE|ERROR)" "$work/$name.log" | tail -n 3
  if [ $status -ne 0 ] || ! grep -q "Successfully proved designs equivalent" "$work/$name.log"; then
    echo "$id: $name not proved"
    return 1
  fi
  echo "$id: $name equivalent"
}

case $mode in

# ----------------------------------------------------------------------------
# Whole module, every file of the design, at the small build unless sizes are given
# ----------------------------------------------------------------------------

  module)
    top=$3
    shift 3
    sizes=("$@")
    [ ${#sizes[@]} -eq 0 ] && sizes=(SBR_SLOTS=64 SBR_GROUPS=16 SBR_STREAM_BITS=512 SBR_MAX_CHILDREN=4)
    defines="-D SYNTHESIS $(printf -- '-D %s ' "${sizes[@]}")"
    gold=$(sed "s#^#$root/#" rtl/sbr.f | tr '\n' ' ')
    gate=$(printf '%s\n' $gold | sed "s#^$root/$file\$#$work/gate.sv#" | tr '\n' ' ')
    cat > "$work/$top.eqy" <<CFG
[gold]
read_slang $defines $gold --top $top
prep -top $top
memory_map

[gate]
read_slang $defines $gate --top $top
prep -top $top
memory_map

[strategy sat]
use sat
depth 2
CFG
    run_eqy "$top"
    ;;

# ----------------------------------------------------------------------------
# One pure function, alone in a wrapper, at each width given
# ----------------------------------------------------------------------------

  function)
    name=$3
    shift 3
    status=0
    for size in "$@"; do
      width=${size%%=*}
      value=${size#*=}
      for side in gold gate; do
        source=$file
        [ $side = gate ] && source=$work/gate.sv
        python3 - "$source" "$name" "$width" "$value" "$work/${side}_$value.sv" <<'PY'
import re
import sys
source, name, width, value, out = sys.argv[1:]
text = open(source).read()
found = re.search(r"^( *)function automatic (.*?) " + name + r"\((.*?)\);\n(.*?)^\1endfunction",
                  text, re.S | re.M)
if found is None:
    sys.exit(f"function {name} not found in {source}")
body = found.group(0)
returned = found.group(2)
argument = found.group(3).rsplit(" ", 1)[0]
# Every localparam the function names is taken over with the module's own formula
params = [line for line in text.split("\n")
          if re.match(r"\s*localparam int \w+ = ", line)
          and re.search(r"\b" + re.escape(line.split()[2]) + r"\b", body)
          and line.split()[2] != width]
open(out, "w").write(
    f"module sbr_fn_wrap\n  import sbr_pkg::*;\n#(\n    parameter int {width} = {value}"
    + "".join(",\n    " + line.strip().rstrip(";") for line in params)
    + f"\n) (\n    input  {argument} operand,\n    output {returned} result\n);\n\n"
    + body + "\n\n"
    f"  assign result = {name}(operand);\n\nendmodule\n")
PY
      done
      cat > "$work/${name}_$value.eqy" <<CFG
[gold]
read_slang -D SYNTHESIS $root/rtl/sbr_pkg.sv $work/gold_$value.sv --top sbr_fn_wrap
prep -top sbr_fn_wrap

[gate]
read_slang -D SYNTHESIS $root/rtl/sbr_pkg.sv $work/gate_$value.sv --top sbr_fn_wrap
prep -top sbr_fn_wrap

[strategy sat]
use sat
depth 1
CFG
      run_eqy "${name}_$value" || status=1
    done
    exit $status
    ;;

  *)
    echo "equiv.sh: unknown mode $mode"
    exit 1
    ;;
esac
