#!/usr/bin/env bash
# Elaborate the design in Yosys and fail on latches, loops, undriven or multiply driven nets
set -eu
out=${1:-build/elab}
mkdir -p "$out"
files=$(grep -v '^#' rtl/jd_top.f | tr '\n' ' ')
models=syn/fakeram_blackbox.sv
cat > "$out/elab.ys" <<YS
read_slang --top jd_top $models $files
hierarchy -check -top jd_top
proc
flatten
opt_clean
tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
tee -o $out/loops.txt check -assert -noinit
stat
YS
echo "== elab: yosys read_slang"
if ! yosys -q -l "$out/elab.log" "$out/elab.ys" > /dev/null; then
  grep -E "ERROR|Warning|found" "$out/elab.log" | head -40
  echo "== elab: FAILED"
  exit 1
fi
if grep -q '\$.*latch\|\$sr' "$out/latches.txt"; then
  echo "== elab: latches found"; cat "$out/latches.txt"; exit 1
fi
for pattern in "multiple conflicting drivers" "is used but has no driver" "found logic loop" "Found and reported [1-9]"; do
  if grep -q "$pattern" "$out/elab.log"; then
    grep "$pattern" "$out/elab.log" | head
    echo "== elab: FAILED on '$pattern'"
    exit 1
  fi
done
grep -A3 "Number of cells" "$out/elab.log" | head -4 || true
echo "== elab: clean"
