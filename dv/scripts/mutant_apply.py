#!/usr/bin/env python3
"""Pick the fault of a drawn mutant line, or apply a table row to a copy."""
import re
import sys

# Fixed operator list, tried in order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" <= ", " < "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("<<", ">>"),
    (">>", "<<"),
    ("~", ""),
    ("!", ""),
]

ASSIGN = re.compile(r"^(\s*[\w.\[\]:'+\- ]+?\s*<=)(.*)$")


def split_assignment(text):
    """Return the part an operator may not touch and the part it may."""
    match = ASSIGN.match(text)
    if match and "(" not in match.group(1):
        return match.group(1), match.group(2)
    return "", text


def mutate(text):
    head, body = split_assignment(text)
    for old, new in OPERATORS:
        if old == "!" and "!=" in body:
            continue
        if old in (">>", "<<") and (">>>" in body or "<<<" in body):
            continue
        if old in body:
            return old, new, head + body.replace(old, new, 1)
    return None


def draw(drawn, first_id):
    number = first_id
    for row in open(drawn):
        kind, line, path = row.rstrip("\n").split("\t")
        text = open(path).read().split("\n")[int(line) - 1]
        result = mutate(text)
        if result is None:
            continue
        print(f"M{number:02d}\t{path}\t{line}\t{kind}\t{text.strip()}\t"
              f"{result[2].strip()}\tpending")
        number += 1


def apply(path, line, old_text, new_text):
    """Apply a row at its line, or at the nearest line that still reads the same."""
    lines = open(path).read().split("\n")
    matches = [i for i, text in enumerate(lines) if text.strip() == old_text]
    if not matches:
        print(f"{path} no longer has the line: {old_text}")
        return 1
    index = min(matches, key=lambda i: abs(i - (int(line) - 1)))
    if index != int(line) - 1:
        print(f"{path}: line moved from {line} to {index + 1}")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new_text
    open(path, "w").write("\n".join(lines))
    return 0


if __name__ == "__main__":
    if sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]))
    elif sys.argv[1] == "apply":
        sys.exit(apply(*sys.argv[2:6]))
