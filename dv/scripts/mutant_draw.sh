#!/usr/bin/env bash
# Draw mutant lines once and append them to the mutant table
#
# Usage: mutant_draw.sh COUNT TABLE [FILE_PATTERN]. Half the lines are drawn with
# shuf from control logic (conditions, state, handshakes) and half from the
# datapath. A pattern limits the draw to the matching RTL files, so that a unit
# that joins later adds its share of rows.
# Each line gets the first operator of the fixed list in mutant_apply.py that
# it contains outside a non-blocking assignment arrow. Rows are only appended.
set -euo pipefail
count=${1:-30}
table=${2:-dv/mutants.tsv}
pattern=${3:-.}
here=$(dirname "$0")
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
head -c 65536 < <(yes jackdaw-das-mutants) > "$work/seed"

# List the RTL files of the units, without packages, wrappers and tables
grep -v '^#' rtl/jd_top.f \
  | grep -v -e jd_pkg -e _pkg.sv -e jd_top.sv -e jd_ram_sp -e jd_rst_sync -e jd_dc_sine_table \
  | grep -E -e "$pattern" > "$work/files"

# Keep executable lines that one operator of the list can change
while read -r file; do
  awk -v f="$file" '
    depth > 0 || /ASSERT\(|assert property|property / {
      depth += gsub(/\(/, "(") - gsub(/\)/, ")")
      if (depth < 0) depth = 0
      next
    }
    /^[[:space:]]*`(ifndef|ifdef) SYNTHESIS/ { skip = 1 }
    skip && /^[[:space:]]*`endif/ { skip = 0; next }
    skip { next }
    /^[[:space:]]*\/\// { next }
    /assume|cover|\$error|\$display|localparam|parameter|typedef|import|`|^[[:space:]]*(input|output|logic|for|end|begin)/ { next }
    /(==|!=|&&|\|\||>=| <= .*[<>=]| < | > | \+ | - |1.b1|1.b0|<<|>>|~|!)/ {
      kind = ($0 ~ /(if |if\(|case|valid|ready|state|busy|pending|==|!=|&&|\|\|)/) ? "control" : "data"
      printf "%s\t%d\t%s\n", kind, FNR, f
    }' "$file"
done < "$work/files" | sort -u > "$work/candidates"

half=$((count / 2))
{
  grep '^control' "$work/candidates" | shuf -n "$half" --random-source="$work/seed" || true
  grep '^data' "$work/candidates" | shuf -n "$((count - half))" --random-source="$work/seed" || true
} > "$work/drawn"

[ -f "$table" ] || printf 'id\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
# Number new rows after the highest id, because rows whose line is gone leave gaps
last=$(tail -n +2 "$table" | cut -f1 | tr -dc '0-9\n' | sort -n | tail -n 1)
next=$(( 10#${last:-0} + 1 ))
python3 "$here/mutant_apply.py" draw "$work/drawn" "$next" >> "$table"
echo "mutant_draw: $(grep -c -v '^id' "$table" || true) rows in $table"
