#!/usr/bin/env bash
# Gate-level simulation of the synthesized jd_top
set -euo pipefail
check=${1:?usage: gate.sh reset|smoke NETLIST OUTPUT_DIR}
netlist=$(realpath -m "${2:?netlist missing}")
out=$(realpath -m "${3:?output folder missing}")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
export TMPDIR=/tmp
cd "$root"

if [ ! -s "$netlist" ]; then
  echo "gate: no netlist at $netlist, run make synth first"
  exit 1
fi
mkdir -p "$out"
libs=("$cells"/*RVT*.v "$cells"/empty.v)

# Run one check and pass only on its closing line
finish() {
  local log=$1
  if grep -q "^TEST PASSED" "$log" && ! grep -q -E "^(TEST FAILED|%Error|%Fatal)" "$log"; then
    echo "gate $check: PASS"
  else
    tail -20 "$log"
    echo "gate $check: FAIL"
    exit 1
  fi
}

case $check in
  reset)
    # Start every flop and RAM word unknown in Icarus and check the control outputs after reset
    echo "== gate: Icarus build of the reset check"
    iverilog -g2012 -o "$out/tb_gate_reset.vvp" -s tb_gate_reset dv/gate/tb_gate_reset.sv \
      rtl/sim/*.sv "$netlist" "${libs[@]}" > "$out/reset_build.log" 2>&1 \
      || { tail -20 "$out/reset_build.log"; echo "gate reset: build FAIL"; exit 1; }
    echo "== gate: Icarus run"
    vvp -n "$out/tb_gate_reset.vvp" | tee "$out/reset.log"
    finish "$out/reset.log"
    ;;
  smoke)
    # Build tb_top around the netlist and run the top_smoke test
    echo "== gate: Verilator build of tb_top around the netlist"
    # Pin the bench to picoseconds, because the cell models carry a timescale of their own
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
      --x-assign unique --timescale 1ps/1ps -O1 --output-split 20000 -CFLAGS -O1 -j "${JOBS:-2}" \
      -Mdir "$out/obj" -f dv/builds/gate_top.f "$netlist" "${libs[@]}" \
      --top-module tb_top -o Vgate_top > "$out/smoke_build.log" 2>&1 \
      || { tail -40 "$out/smoke_build.log"; echo "gate smoke: build FAIL"; exit 1; }
    echo "== gate: top_smoke on the netlist"
    "$out/obj/Vgate_top" +verilator+rand+reset+2 +verilator+seed+7 +seed=1 +test=smoke +max_cycles=20000 \
      +dump_dir="$out/smoke" > "$out/smoke.log" 2>&1 || true
    finish "$out/smoke.log"
    ;;
  *)
    echo "gate: unknown check $check"
    exit 1
    ;;
esac
