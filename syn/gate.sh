#!/usr/bin/env bash
# Gate-level simulation of the synthesized jd_top
set -euo pipefail
check=${1:?usage: gate.sh reset|smoke|e2e|chirp NETLIST OUTPUT_DIR}
netlist=$(realpath -m "${2:?netlist missing}")
out=$(realpath -m "${3:?output folder missing}")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
liberty=("$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE,SEQ}_RVT_TT_nldm_*.lib*)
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
    iverilog -g2012 -o "$out/tb_gate_reset.vvp" -s tb_gate_reset -I dv/harness rtl/jd_pkg.sv \
      dv/gate/tb_gate_reset.sv rtl/sim/*.sv "$netlist" "${libs[@]}" > "$out/reset_build.log" 2>&1 \
      || { tail -20 "$out/reset_build.log"; echo "gate reset: build FAIL"; exit 1; }
    echo "== gate: Icarus run"
    vvp -n "$out/tb_gate_reset.vvp" | tee "$out/reset.log"
    finish "$out/reset.log"
    ;;
  smoke)
    # Write every cell instance as its liberty function, one expression per output, and keep the design modules.
    # Verilator spends more than an hour deciding the inlining of several hundred thousand cell instances, and a
    # Yosys flatten, which writes each function as two-input gates, doubles its memory.
    echo "== gate: Yosys reads the liberty cell functions"
    rm -f "$out/netlist.sha1"
    script=""
    for lib in "${liberty[@]}"; do
      script+="read_liberty -ignore_miss_func $lib; "
    done
    script+="write_verilog -noattr $out/liberty_cells.v"
    yosys -q -l "$out/cells.log" -p "$script" > /dev/null \
      || { tail -20 "$out/cells.log"; echo "gate smoke: Yosys FAIL"; exit 1; }
    echo "== gate: cell functions written into the netlist"
    python3 dv/gate/gate_inline.py "$out/liberty_cells.v" "$netlist" "$out/jd_top_cells.v" "$out/liberty_cells_lib.v" \
      || { echo "gate smoke: cell functions FAIL"; exit 1; }

    # Compare every cell type of the netlist, in the form written into it, with the PDK model in Icarus
    echo "== gate: liberty cells against the PDK cell models"
    python3 syn/gate_cells.py "$out/liberty_cells_lib.v" "$netlist" "$out/tb_gate_cells.v"
    iverilog -g2012 -o "$out/tb_gate_cells.vvp" -s tb_gate_cells "$out/tb_gate_cells.v" "$out/liberty_cells_lib.v" \
      "${libs[@]}" > "$out/cells_build.log" 2>&1 \
      || { tail -20 "$out/cells_build.log"; echo "gate smoke: cell bench build FAIL"; exit 1; }
    vvp -n "$out/tb_gate_cells.vvp" > "$out/cells_check.log" 2>&1 || true
    if ! grep -q "^TEST PASSED" "$out/cells_check.log"; then
      grep -E "MISMATCH|^gate cells" "$out/cells_check.log" | head -20
      echo "gate smoke: cell comparison FAIL"
      exit 1
    fi
    grep "^gate cells" "$out/cells_check.log"

    # Build tb_top around the netlist and run the top_smoke test. The C++ is compiled file by file without
    # optimization and after Verilator has exited, because it is several hundred MB.
    echo "== gate: Verilator build of tb_top around the netlist"
    verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
      --x-assign unique --timescale 1ps/1ps -O1 --output-split 50000 --output-groups 0 \
      -Mdir "$out/obj" -f dv/builds/gate_top.f -CFLAGS -O0 "$out/jd_top_cells.v" \
      --top-module tb_top -o Vgate_top > "$out/smoke_build.log" 2>&1 \
      || { tail -40 "$out/smoke_build.log"; echo "gate smoke: Verilator FAIL"; exit 1; }
    echo "== gate: C++ build"
    make -C "$out/obj" -f Vtb_top.mk -j "${JOBS:-2}" >> "$out/smoke_build.log" 2>&1 \
      || { tail -40 "$out/smoke_build.log"; echo "gate smoke: build FAIL"; exit 1; }
    sha1sum "$netlist" | cut -d' ' -f1 > "$out/netlist.sha1"
    echo "== gate: top_smoke on the netlist"
    "$out/obj/Vgate_top" +verilator+rand+reset+2 +verilator+seed+7 +seed=1 +test=smoke +max_cycles=20000 \
      +dump_dir="$out/smoke" > "$out/smoke.log" 2>&1 || true
    finish "$out/smoke.log"
    ;;
  e2e | chirp)
    # Run a longer test on the bench that the smoke check built from the same netlist
    if [ ! -x "$out/obj/Vgate_top" ] || [ "$(sha1sum "$netlist" | cut -d' ' -f1)" != "$(cat "$out/netlist.sha1")" ]; then
      echo "gate $check: no bench of this netlist in $out, run make gate-smoke first"
      exit 1
    fi
    if [ "$check" = e2e ]; then
      args=(+seed=2 +test=e2e +max_cycles=400000)
    else
      args=(+seed=81 +test=chirp_smoke +max_cycles=150000)
    fi
    echo "== gate: ${args[1]#+test=} on the netlist"
    "$out/obj/Vgate_top" +verilator+rand+reset+2 +verilator+seed+7 "${args[@]}" +dump_dir="$out/$check" \
      > "$out/$check.log" 2>&1 || true
    finish "$out/$check.log"
    ;;
  *)
    echo "gate: unknown check $check"
    exit 1
    ;;
esac
