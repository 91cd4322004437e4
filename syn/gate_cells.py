#!/usr/bin/env python3
"""Icarus bench that compares the liberty cells with the PDK cell models."""
import re
import sys
from pathlib import Path

SEQUENTIAL_STEPS = 4000
CELL_USE = re.compile(r"^\s+(\w+_ASAP7_75t_R)\s", re.M)
LIB_MODULE = re.compile(r"^module (\w+)_lib\((.*?)\);(.*?)^endmodule", re.M | re.S)


def read_cells(path):
    cells = {}
    for match in LIB_MODULE.finditer(Path(path).read_text()):
        body = match.group(3)
        inputs = re.findall(r"^\s*input (\w+);", body, re.M)
        outputs = re.findall(r"^\s*output (\w+);", body, re.M)
        cells[match.group(1)] = (inputs, outputs)
    return cells


def compare(lines, name, index, outputs, where):
    for pin in outputs:
        a, b = f"c{index}_{pin}_pdk", f"c{index}_{pin}_lib"
        lines.append(f"      if ({a} !== {b}) begin")
        lines.append("        errors = errors + 1;")
        lines.append(f'        $display("MISMATCH {name} {pin} {where}=%0d pdk=%b lib=%b", i, {a}, {b});')
        lines.append("      end")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: gate_cells.py LIB_CELLS_V NETLIST BENCH")
    cells = read_cells(sys.argv[1])
    used = sorted(set(CELL_USE.findall(Path(sys.argv[2]).read_text())))
    missing = [name for name in used if name not in cells]
    if not used or missing:
        sys.exit(f"gate_cells: no liberty function for {' '.join(missing) or 'any cell'}")

    # Declare one PDK model and one liberty cell per type, on shared inputs
    lines = ["`timescale 1ns/10ps", "module tb_gate_cells;", "  integer errors = 0;", "  integer i;"]
    for index, name in enumerate(used):
        inputs, outputs = cells[name]
        for pin in inputs:
            lines.append(f"  reg c{index}_{pin};")
        for kind in ("pdk", "lib"):
            for pin in outputs:
                lines.append(f"  wire c{index}_{pin}_{kind};")
            ports = [f".{pin}(c{index}_{pin})" for pin in inputs]
            ports += [f".{pin}(c{index}_{pin}_{kind})" for pin in outputs]
            module = name if kind == "pdk" else f"{name}_lib"
            lines.append(f"  {module} u{index}_{kind} ({', '.join(ports)});")

    # Try every input word of a gate, and random clock, data and reset steps of a flip-flop
    lines.append("  initial begin")
    for index, name in enumerate(used):
        inputs, outputs = cells[name]
        if "CLK" not in inputs:
            lines.append(f"    for (i = 0; i < {1 << len(inputs)}; i = i + 1) begin")
            if inputs:
                lines.append("      {" + ", ".join(f"c{index}_{pin}" for pin in inputs) + "} = i;")
            lines.append("      #1;")
            compare(lines, name, index, outputs, "input")
            lines.append("    end")
            continue
        controls = [pin for pin in inputs if pin not in ("CLK", "D")]
        lines.append(f"    c{index}_CLK = 0;")
        lines.append(f"    c{index}_D = 0;")
        for pin in controls:
            lines.append(f"    c{index}_{pin} = 1;")
        lines.append(f"    #5 c{index}_CLK = 1;")
        lines.append(f"    #5 c{index}_CLK = 0;")
        lines.append(f"    for (i = 0; i < {SEQUENTIAL_STEPS}; i = i + 1) begin")
        lines.append(f"      c{index}_D = $random;")
        for pin in controls:
            lines.append(f"      c{index}_{pin} = ($random % 8) != 0;")
        lines.append(f"      #2 c{index}_CLK = $random;")
        lines.append("      #2;")
        compare(lines, name, index, outputs, "step")
        lines.append("    end")
    lines.append(f'    $display("gate cells: %0d mismatches in {len(used)} cell types", errors);')
    lines.append('    if (errors == 0) $display("TEST PASSED");')
    lines.append('    else $display("TEST FAILED");')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    Path(sys.argv[3]).write_text("\n".join(lines) + "\n")
    print(f"gate_cells: {len(used)} cell types")


if __name__ == "__main__":
    main()
