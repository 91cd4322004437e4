#!/usr/bin/env bash
# Run the OpenROAD flow on the full design or on one unit
set -euo pipefail
stage=$1
out=$(realpath -m "${2:-build/syn}")
design=${JD_DESIGN:-jd_top}
root=$(pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
export TMPDIR=/tmp

mkdir -p "$out/$design"
case $stage in
  synth) targets="synth" ;;
  pnr) targets="synth floorplan place cts route finish" ;;
  *) echo "unknown stage $stage"; exit 1 ;;
esac

# Run each stage and keep the reports outside the repository
for target in $targets; do
  echo "== flow: $design $target"
  make -C "$out/$design" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" JD_ROOT="$root" DESIGN_NAME="$design" \
    WORK_HOME="$out/$design" NUM_CORES="$(nproc)" "$target"
done
echo "== flow: reports in $out/$design/reports"
