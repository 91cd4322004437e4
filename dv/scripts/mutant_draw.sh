#!/usr/bin/env bash
# Draw mutant lines once and append them to the mutant table
#
# Usage: mutant_draw.sh COUNT TABLE. Half the lines are drawn from control
# logic (conditions, state, handshakes) and half from the datapath. Each line
# gets the first operator of the fixed list below that it contains. Rows are
# only ever appended.
set -euo pipefail
count=${1:-30}
table=${2:-dv/mutants.tsv}
seed_file=$(mktemp)
trap 'rm -f "$seed_file"' EXIT
yes jackdaw-das-mutants | head -c 65536 > "$seed_file"

# Fixed operator list, tried in order: old and new text
operators=(
  "==|!="
  "!=|=="
  "&&|||"
  "|||&&"
  ">=|>"
  "<=|<"
  " + | - "
  " - | + "
  "1'b1|1'b0"
  "1'b0|1'b1"
  "<<|>>"
  "~|"
)

units=$(grep -o 'rtl/jd_[a-z_]*\.sv' rtl/jd_top.f | grep -v -e jd_pkg -e jd_top -e jd_ram_sp -e jd_rst_sync)
candidates=$(mktemp)
trap 'rm -f "$seed_file" "$candidates"' EXIT

# List every line inside a module body that one operator can change
for file in $units $(ls rtl/jd_*_*.sv 2>/dev/null | grep -v -e jd_ram_sp -e jd_rst_sync -e jd_dc_sine_table); do
  awk -v f="$file" '
    /^[[:space:]]*\/\// { next }
    /assert|assume|cover|\$error|\$display|localparam|parameter|import|`/ { next }
    /always_ff|always_comb|assign|<=|=/ { body = 1 }
    body && /(==|!=|&&|\|\||>=|<=| \+ | - |1.b1|1.b0|<<|~)/ {
      kind = ($0 ~ /(if|case|valid|ready|state|_q <=.*\?|==|!=|&&|\|\|)/) ? "control" : "data"
      printf "%s\t%d\t%s\n", kind, FNR, f
    }' "$file"
done | sort -u > "$candidates"

half=$((count / 2))
{
  grep '^control' "$candidates" | shuf -n "$half" --random-source="$seed_file"
  grep '^data' "$candidates" | shuf -n "$((count - half))" --random-source="$seed_file"
} | while IFS=$'\t' read -r kind line file; do
  text=$(sed -n "${line}p" "$file")
  for op in "${operators[@]}"; do
    old=${op%%|*}
    new=${op#*|}
    [ "$op" = "|||&&" ] && { old="||"; new="&&"; }
    [ "$op" = "&&|||" ] && { old="&&"; new="||"; }
    if [[ "$text" == *"$old"* ]]; then
      mutated=${text/"$old"/"$new"}
      printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$file" "$line" "$kind" "$(echo "$text" | sed 's/^ *//')" \
        "$(echo "$mutated" | sed 's/^ *//')" "TBD"
      break
    fi
  done
done > "$table.new"

[ -f "$table" ] || printf 'id\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
next=$(($(grep -c -v '^id' "$table") + 1))
while IFS= read -r row; do
  printf 'M%02d\t%s\n' "$next" "$row" >> "$table"
  next=$((next + 1))
done < "$table.new"
rm -f "$table.new"
echo "mutant_draw: $(grep -c -v '^id' "$table") rows in $table"
