#!/usr/bin/env bash
# Prove a mutant of the table equivalent to the RTL with a miter
#
# Usage: run.sh OUT ID. The row's file is mutated in a copy, its module renamed with a _mut suffix,
# and dv/formal/equiv/MODULE_miter.sv, which instantiates both, is proved by k-induction from a
# common reset. The miter asserts that the two copies' registers agree wherever the RTL reads them,
# which is the invariant the induction needs, as well as every output. The proof passes only when
# sby reports PASS for both the base case and the induction; anything else fails.
set -uo pipefail
out=$(realpath -m "${1:?usage: run.sh OUT ID}")
wanted=${2:?usage: run.sh OUT ID}
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/formal/equiv
export TMPDIR=/tmp

# Find the row
row=$(awk -F'\t' -v id="$wanted" '$1 == id' "$root/dv/mutants.tsv")
[ -n "$row" ] || { echo "equiv: no row $wanted"; exit 1; }
IFS=$'\t' read -r _ file line _ old new _ <<< "$row"
module=$(basename "$file" .sv)
harness=$here/${module}_miter.sv
[ -f "$harness" ] || { echo "equiv: no miter for $module"; exit 1; }

# Build the mutated copy next to the original files
work=$out/$wanted
rm -rf "$work"
mkdir -p "$work"
files=()
while read -r path; do
  [ -n "$path" ] || continue
  cp "$root/$path" "$work/"
  files+=("$(basename "$path")")
done < "$here/${module}_miter.f"
cp "$root/$file" "$work/${module}_mut.sv"
python3 "$root/dv/scripts/mutant_apply.py" apply "$work/${module}_mut.sv" "$line" "$old" "$new" > "$work/apply.log" \
  || { echo "equiv: $wanted does not apply"; exit 1; }
sed -i "s/^module $module\b/module ${module}_mut/" "$work/${module}_mut.sv"
cp "$harness" "$work/"
files+=("${module}_mut.sv" "${module}_miter.sv")

# Write and run the proof
{
  echo "[options]"
  echo "mode prove"
  echo "depth 3"
  echo "multiclock off"
  echo
  echo "[engines]"
  echo "smtbmc yices"
  echo
  echo "[script]"
  echo "read_slang -D FORMAL -D SYNTHESIS --top ${module}_miter ${files[*]}"
  echo "prep -top ${module}_miter"
  echo
  echo "[files]"
  for name in "${files[@]}"; do echo "$name"; done
} > "$work/equiv.sby"
echo "== equiv: $wanted ($file:$line) against the RTL"
if (cd "$work" && timeout 1200 sby -f equiv.sby > sby.log 2>&1) && grep -q "DONE (PASS" "$work/sby.log"; then
  echo "equiv: $wanted proved equivalent"
  exit 0
fi
tail -5 "$work/sby.log"
echo "equiv: $wanted not proved"
exit 1
