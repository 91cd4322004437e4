#!/usr/bin/env python3
"""Write every standard cell of a netlist as its liberty function in place."""
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module (\w+)\((.*?)\);(.*?)^endmodule", re.M | re.S)
TOKEN = re.compile(r"\\\S+ |[A-Za-z_][\w$]*|\d+'[bhd][0-9a-fA-FxXzZ]+|\S")
CELL = re.compile(r"^\s+(\w+_ASAP7_75t_[RLS])\s+(\\\S+ |\S+)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?$")


class Cell:
    """Liberty function of one cell type, as one expression per output and per flop input."""

    def __init__(self, name, body):
        self.name = name
        self.inputs = re.findall(r"^\s*input (\w+);", body, re.M)
        self.outputs = re.findall(r"^\s*output (\w+);", body, re.M)
        self.regs = re.findall(r"^\s*reg (\w+);", body, re.M)
        self.assigns = dict(re.findall(r"^\s*assign (\w+) = (.*);$", body, re.M))
        self.blocks = {}
        for block in re.findall(r"^\s*always @\((.*?)\)\n((?:\s+(?:if|else|\w+ <=).*\n)+)", body, re.M):
            events = [event.split() for event in block[0].split(",")]
            steps = [re.match(r"\s*(?:else )?(?:if \((\w+)\) )?(\w+) <= (.*);", line).groups()
                     for line in block[1].splitlines()]
            self.blocks[steps[0][1]] = (events, steps)

        # Keep only the flops that reach an output
        self.output_exprs = {pin: self.compose(pin) for pin in self.outputs}
        used = set()
        for expr in self.output_exprs.values():
            used |= {token for token in expr if token in self.regs}
        self.used_regs = sorted(used)

    def compose(self, name):
        if name not in self.assigns:
            return [name]
        tokens = []
        for token in TOKEN.findall(self.assigns[name]):
            if token in self.assigns and token not in self.inputs:
                sub = self.compose(token)
                tokens += sub if len(sub) == 1 else ["("] + sub + [")"]
            else:
                tokens.append(token)
        return tokens


def render(tokens, bind):
    return " ".join(bind.get(token, token).rstrip() + " " if token in bind or token.startswith("\\")
                    else token for token in tokens).replace("  ", " ")


def read_cells(path):
    return {m.group(1): Cell(m.group(1), m.group(3)) for m in MODULE.finditer(Path(path).read_text())}


def event(edge, tokens, bind):
    if len(tokens) == 2 and tokens[0] == "~" and tokens[1] in bind:
        return f"{'negedge' if edge == 'posedge' else 'posedge'} {render(tokens[1:], bind)}"
    if len(tokens) == 1:
        return f"{edge} {render(tokens, bind)}"
    return f"{edge} ({render(tokens, bind)})"


def emit(cell, bind, lines):
    """Append the statements of one instance, with bind mapping pins and flops to nets."""
    for reg in cell.used_regs:
        lines.append(f"  reg {bind[reg]};")
    for reg in cell.used_regs:
        events, steps = cell.blocks[reg]
        sens = ", ".join(event(edge, cell.compose(name), bind) for edge, name in events)
        lines.append(f"  always @({sens})")
        for index, (cond, target, value) in enumerate(steps):
            head = "" if index == 0 else "else "
            if cond:
                head += f"if ({render(cell.compose(cond), bind)}) "
            value_tokens = [t for token in TOKEN.findall(value)
                            for t in (cell.compose(token) if token in cell.assigns else [token])]
            lines.append(f"    {head}{bind[target]} <= {render(value_tokens, bind)};")
    for pin, expr in cell.output_exprs.items():
        lines.append(f"  assign {bind[pin]} = {render(expr, bind)};")


def write_templates(cells, used, path):
    lines = []
    for name in sorted(used):
        cell = cells[name]
        ports = cell.inputs + cell.outputs
        lines.append(f"module {name}_lib({', '.join(ports)});")
        lines += [f"  input {pin};" for pin in cell.inputs]
        lines += [f"  output {pin};" for pin in cell.outputs]
        bind = {pin: pin for pin in ports}
        bind.update({reg: f"{reg}_state" for reg in cell.used_regs})
        emit(cell, bind, lines)
        lines.append("endmodule")
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: gate_inline.py LIBERTY_CELLS_V NETLIST OUTPUT TEMPLATES")
    cells = read_cells(sys.argv[1])
    used = set()
    count = 0
    out = open(sys.argv[3], "w")
    source = open(sys.argv[2])
    for line in source:
        match = CELL.match(line)
        if not match:
            out.write(line)
            continue

        # Collect the pins of one instance
        name, instance = match.groups()
        if name not in cells:
            sys.exit(f"gate_inline: no liberty function for {name}")
        cell = cells[name]
        used.add(name)
        pins = {}
        for pin_line in source:
            if pin_line.strip() == ");":
                break
            pin = PIN.match(pin_line)
            if not pin:
                sys.exit(f"gate_inline: cannot read pin line of {instance.strip()}: {pin_line.strip()}")
            pins[pin.group(1)] = pin.group(2).strip()

        # Bind the pins to their nets, and flops and unconnected outputs to new nets named after the instance
        base = instance.strip().lstrip("\\")
        bind = {}
        lines = []
        for pin in cell.inputs:
            if not pins.get(pin):
                sys.exit(f"gate_inline: input {pin} of {instance.strip()} is not connected")
            net = pins[pin]
            bind[pin] = f"({net})" if "{" in net or "," in net else net
        for pin in cell.outputs:
            net = pins.get(pin, "")
            if not net:
                net = f"\\{base}.{pin} "
                lines.append(f"  wire {net};")
            bind[pin] = net if not net.startswith("\\") else net.rstrip() + " "
        for reg in cell.used_regs:
            bind[reg] = f"\\{base}.{reg} "
        emit(cell, bind, lines)
        out.write("\n".join(lines) + "\n")
        count += 1
    out.close()
    write_templates(cells, used, sys.argv[4])
    print(f"gate_inline: {count} cells of {len(used)} types written as their liberty functions")


if __name__ == "__main__":
    main()
