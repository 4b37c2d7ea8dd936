#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw one-line RTL mutants into table.tsv
# ============================================================================
# Usage: draw.sh COUNT SEED FILE...   (appends rows; existing rows are kept)
#   SBR_DRAW_SINCE  draw only lines whose text is new since this revision
#   SBR_DRAW_TEST   test for every drawn row, instead of the file's own
set -euo pipefail
cd "$(dirname "$0")/../.."

count=$1
seed=$2
shift 2
table=dv/mutants/table.tsv
[ -f "$table" ] || printf 'id\tfile\tline\told\tnew\ttest\n' > "$table"
# Numbers continue after the highest id, since rows whose line is gone leave the table
next=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed 's/^0*//') + 1 ))

# Test that must catch a fault in each file
test_for() {
  if [ -n "${SBR_DRAW_TEST:-}" ]; then
    echo "$SBR_DRAW_TEST"
    return
  fi
  case $(basename "$1" .sv) in
    sbr_fp32_add) echo "dv/unit/fp32_add" ;;
    sbr_lane) echo "dv/unit/lane" ;;
    sbr_widen|sbr_narrow) echo "dv/unit/convert" ;;
    sbr_secded_enc|sbr_secded_dec) echo "dv/unit/secded" ;;
    sbr_slot_alloc|sbr_alloc_lookup|sbr_alloc_decide|sbr_alloc_pool|sbr_free_list) echo "dv/unit/slot_alloc" ;;
    sbr_tracker) echo "dv/unit/tracker" ;;
    sbr_cmd_engine|sbr_cmd_queue|sbr_cmd_contexts|sbr_cmd_compl|sbr_cmd_park|sbr_cmd_walker)
      echo "dv/unit/cmd_engine" ;;
    sbr_regs|sbr_counters|sbr_event_queue|sbr_op_issue|sbr_group_table) echo "dv/tests_top/test_commands.py" ;;
    sbr_reliability|sbr_copy_queue|sbr_notify_queue) echo "dv/tests_top/test_reliability.py" ;;
    sbr_ingress|sbr_ingress_rows) echo "dv/tests_top/test_drops.py" ;;
    *) echo "dv/tests_top/test_datapath.py" ;;
  esac
}

# Fixed operator list, tried in order on the drawn line
apply() {
  local text=$1 out
  for rule in 's/ == / != /' 's/ != / == /' 's/ && / || /' 's/ || / \&\& /' \
              's/ <= \(.*\);$/ <= ~(\1);/' 's/ < / <= /' 's/ > / >= /' \
              "s/1'b1/1'b0/" "s/1'b0/1'b1/" 's/ + / - /' 's/ - / + /' \
              's/!\([a-z_]\)/\1/' 's/= \([a-z_][a-z_0-9.]*\);$/= ~\1;/'; do
    out=$(printf '%s' "$text" | sed "$rule")
    if [ "$out" != "$text" ]; then printf '%s' "$out"; return 0; fi
  done
  return 1
}

# Lines of the RTL at SBR_DRAW_SINCE. A line whose exact text is among them
# is not new, so code that only moved between files is not drawn.
if [ -n "${SBR_DRAW_SINCE:-}" ]; then
  base_lines=$(mktemp)
  trap 'rm -f "$base_lines"' EXIT
  git ls-tree --name-only "$SBR_DRAW_SINCE" rtl/ | grep '\.sv$' |
    while read -r path; do git show "$SBR_DRAW_SINCE:$path"; done > "$base_lines"
fi

# Candidate lines: logic statements only, no comments, declarations, reset branches or
# assertion blocks
candidates=$(for f in "$@"; do
  awk -v f="$f" '
    /`ifndef SYNTHESIS/ {skip = 1}
    skip && /`endif/ {skip = 0; next}
    skip {next}
    /^ *\/\// {next}
    /if \(!rst_n\)/ {reset = 1; depth = 0}
    reset {
      if (depth == 1 && / end else/) {reset = 0; next}
      depth += gsub(/begin/, "begin") - gsub(/(^| )end( |$)/, "end")
      if (depth <= 0) reset = 0
      next
    }
    /assert property|cover property|^ *(logic|input|output|localparam|parameter|typedef|module|import)/ {next}
    /(==|!=|&&|\|\||<=|<|>| \+ | - |1.b[01]|!)/ {print f ":" NR}
  ' "$f" | if [ -n "${SBR_DRAW_SINCE:-}" ]; then
    while IFS=: read -r file line; do
      sed -n "${line}p" "$file" | grep -qxF -f "$base_lines" || echo "$file:$line"
    done
  else
    cat
  fi
done | shuf --random-source=<(yes "$seed"))

drawn=0
for c in $candidates; do
  [ "$drawn" -lt "$count" ] || break
  file=${c%%:*}
  line=${c##*:}
  grep -qP "^[^\t]*\t$file\t$line\t" "$table" && continue
  old=$(sed -n "${line}p" "$file")
  new=$(apply "$old") || continue
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$old" "$new" "$(test_for "$file")" >> "$table"
  next=$((next + 1))
  drawn=$((drawn + 1))
done
echo "drew $drawn mutants into $table"
