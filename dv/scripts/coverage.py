#!/usr/bin/env python3
"""Coverage report of the RTL and the covergroups from the merged Verilator data."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

HEADER = "# SystemC::Coverage-3"
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
SEPARATOR = " :: "
CODE_TYPES = ("line", "branch")
BRANCH_COMMENTS = ("case", "elsif", "if", "else")
ANON_PREFIX = "__vlAnonCG_"


class ReportError(Exception):
    pass


# Parse one merged .dat file into a list of key dictionaries with counts
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        lines = handle.read().split("\n")
    if lines and lines[-1] == "":
        lines.pop()
    if not lines or lines[0] != HEADER:
        raise ReportError(f"{path}: first line is not '{HEADER}'")
    for number, text in enumerate(lines[1:], start=2):
        match = POINT_RE.match(text)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse: {text[:120]!r}")
        fields = match.group(1).split("\x01")
        if fields[0] != "":
            raise ReportError(f"{path}:{number}: key does not start with a field separator")
        keys = {}
        for field in fields[1:]:
            name, sep, value = field.partition("\x02")
            if not sep or name in keys:
                raise ReportError(f"{path}:{number}: malformed key field {field!r}")
            keys[name] = value
        if "t" not in keys:
            raise ReportError(f"{path}:{number}: point without a type")
        keys["count"] = int(match.group(2))
        points.append(keys)
    return points


# Expand a statement range such as "10-11,14" into line numbers
def source_lines(point):
    text = point.get("S") or point.get("l", "")
    lines = []
    for part in text.split(","):
        low, sep, high = part.partition("-")
        if not low.isdigit() or (sep and not high.isdigit()):
            raise ReportError(f"{point.get('f')}: cannot parse statement lines {text!r}")
        lines.extend(range(int(low), int(high if sep else low) + 1))
    return lines


# Read a file of records separated by " :: ", skipping comments and blank lines
def read_table(path, fields):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in text.split(SEPARATOR)]
            if len(parts) != fields or not all(parts):
                raise ReportError(f"{path}:{number}: expected {fields} fields separated by '{SEPARATOR.strip()}'")
            rows.append((number, parts))
    return rows


def read_units(path):
    units = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            parts = text.split()
            if len(parts) != 2:
                raise ReportError(f"{path}:{number}: expected a file pattern and a unit")
            units.append((parts[0], parts[1]))
    return units


def unit_of(units, path):
    for pattern, unit in units:
        if fnmatch.fnmatch(path, pattern):
            return unit
    return None


class Exclusion:
    def __init__(self, path, number, parts):
        self.where = f"{path}:{number}"
        self.files, self.kind, pattern, self.reason = parts
        self.removed = []
        if self.kind == "line":
            self.begin = re.compile(pattern)
            self.end = None
        elif self.kind == "region":
            begin, sep, end = pattern.partition(" => ")
            if not sep:
                raise ReportError(f"{self.where}: a region needs 'begin-pattern => end-pattern'")
            self.begin = re.compile(begin.strip())
            self.end = re.compile(end.strip())
        else:
            raise ReportError(f"{self.where}: kind must be line or region, not {self.kind!r}")

    # Lines of one file that this exclusion removes
    def lines(self, path, text):
        if not fnmatch.fnmatch(path, self.files):
            return set()
        found = set()
        inside = False
        for number, line in enumerate(text, start=1):
            if self.end is None:
                if self.begin.search(line):
                    found.add(number)
            elif inside:
                found.add(number)
                if self.end.search(line):
                    inside = False
            elif self.begin.search(line):
                found.add(number)
                inside = True
        return found


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{percent(hit, total):6.2f} % ({hit}/{total})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs-dir", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-zero", required=True)
    parser.add_argument("--covergroups", required=True, action="append")
    parser.add_argument("--line-goal", type=float, default=90.0)
    parser.add_argument("--branch-goal", type=float, default=90.0)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()
    failures = []
    report = []

    def say(text=""):
        report.append(text)
        print(text, flush=True)

    # Collect the data of every run
    os.makedirs(args.out, exist_ok=True)
    data = []
    for run in args.runs:
        path = os.path.join(args.runs_dir, f"{run}.cov.dat")
        result_path = os.path.join(args.runs_dir, f"{run}.result")
        result = open(result_path).read().strip() if os.path.exists(result_path) else "MISSING"
        if os.path.exists(path):
            data.append(path)
        elif result == "XFAIL":
            say(f"run {run}: no coverage data (known-issue run that failed), left out")
        else:
            failures.append(f"run {run}: no coverage data (run result {result})")
    if failures:
        for text in failures:
            say(f"FAIL {text}")
        say("coverage: the data of the runs above are missing, run make test first")
        return 1
    say(f"== coverage: merge {len(data)} runs")

    # Merge with verilator_coverage and write the lcov and annotated forms next to the merged data
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(args.out, "merged.info"), merged],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"), "--annotate-points",
                    merged], check=True, stdout=subprocess.DEVNULL)
    points = read_points(merged)

    # Sort the points into design code and covergroup bins
    units = read_units(args.units)
    code = {}
    bins = {}
    other = 0
    for point in points:
        kind = point["t"]
        path = point.get("f", "")
        if kind in CODE_TYPES:
            if not path.startswith("rtl/") or path.startswith("rtl/sim/"):
                other += 1
                continue
            if "l" not in point or "n" not in point or "o" not in point:
                raise ReportError(f"{path}: code point without line, column or comment: {point}")
            key = (path, int(point["l"]), int(point["n"]), kind, point["o"], point.get("S", ""))
            code[key] = code.get(key, 0) + point["count"]
        elif kind == "covergroup":
            # Verilator names a covergroup declared in a class with a prefix
            name = point.get("h", "")
            if name.startswith(ANON_PREFIX):
                name = name[len(ANON_PREFIX):]
            if name.count(".") < 2:
                raise ReportError(f"covergroup point without group, coverpoint and bin: {name!r}")
            bins[name] = bins.get(name, 0) + point["count"]
        elif path.startswith("rtl/") and not path.startswith("rtl/sim/"):
            raise ReportError(f"{path}: point of unknown type {kind!r}")
        else:
            other += 1
    say(f"== coverage: {len(code)} design code points, {len(bins)} covergroup bins, "
        f"{other} testbench and library points left out")

    # Map every design file to its unit
    files = sorted({key[0] for key in code})
    file_unit = {}
    for path in files:
        unit = unit_of(units, path)
        if unit is None:
            raise ReportError(f"{path}: no unit in {args.units}")
        file_unit[path] = unit
    for path in sorted(glob.glob("rtl/*.sv")):
        if unit_of(units, path) is None:
            raise ReportError(f"{path}: no unit in {args.units}")

    # Apply the exclusions by text, so that they follow the code through edits
    exclusions = [Exclusion(args.exclusions, number, parts) for number, parts in read_table(args.exclusions, 4)]
    excluded = {}
    for path in files:
        with open(path, encoding="utf-8") as handle:
            text = handle.read().split("\n")
        for exclusion in exclusions:
            lines = exclusion.lines(path, text)
            if not lines:
                continue
            for key in [key for key in code if key[0] == path and key[1] in lines]:
                exclusion.removed.append((key, code[key]))
                excluded[key] = code.pop(key)
    say()
    say("Exclusions")
    for exclusion in exclusions:
        say(f"  {exclusion.where} {exclusion.files} {exclusion.kind}: {exclusion.reason}")
        if not exclusion.removed:
            failures.append(f"exclusion {exclusion.where} matches no coverage point")
            say("    FAIL matches no coverage point")
        for key, count in sorted(exclusion.removed):
            say(f"    removed {key[0]}:{key[1]} {key[3]} {key[4]} (hits {count})")

    # Count lines and branches per file
    line_hits = {}
    branches = {}
    for key, count in code.items():
        path, line, column, kind, comment, _ = key
        for number in source_lines({"f": path, "S": key[5], "l": str(line)}):
            line_hits[(path, number)] = max(line_hits.get((path, number), 0), count)
        if kind == "branch" or comment in BRANCH_COMMENTS:
            branches[key] = count

    def tally(select):
        lines_total = sum(1 for key in line_hits if select(key[0]))
        lines_hit = sum(1 for key, count in line_hits.items() if select(key[0]) and count > 0)
        branch_total = sum(1 for key in branches if select(key[0]))
        branch_hit = sum(1 for key, count in branches.items() if select(key[0]) and count > 0)
        return lines_hit, lines_total, branch_hit, branch_total

    say()
    say(f"{'Unit':24} {'Lines':>24} {'Branches':>24}")
    for unit in sorted(set(file_unit.values())):
        lines_hit, lines_total, branch_hit, branch_total = tally(lambda path, u=unit: file_unit[path] == u)
        say(f"{unit:24} {figure(lines_hit, lines_total):>24} {figure(branch_hit, branch_total):>24}")
    lines_hit, lines_total, branch_hit, branch_total = tally(lambda path: True)
    say(f"{'whole design':24} {figure(lines_hit, lines_total):>24} {figure(branch_hit, branch_total):>24}")
    if lines_total == 0 or branch_total == 0:
        failures.append("no design lines or branches in the data")
    if percent(lines_hit, lines_total) < args.line_goal:
        failures.append(f"line coverage {percent(lines_hit, lines_total):.2f} % is below {args.line_goal} %")
    if percent(branch_hit, branch_total) < args.branch_goal:
        failures.append(f"branch coverage {percent(branch_hit, branch_total):.2f} % is below {args.branch_goal} %")

    say()
    say(f"{'File':36} {'Lines':>24} {'Branches':>24}")
    for path in files:
        lines_hit, lines_total, branch_hit, branch_total = tally(lambda p, f=path: p == f)
        say(f"{path:36} {figure(lines_hit, lines_total):>24} {figure(branch_hit, branch_total):>24}")

    # List the missed lines and branches for the annotated sources
    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as handle:
        for path, number in sorted(key for key, count in line_hits.items() if count == 0):
            handle.write(f"line {path}:{number}\n")
        for key in sorted(key for key, count in branches.items() if count == 0):
            handle.write(f"branch {key[0]}:{key[1]} {key[4]}\n")

    # Covergroups: every declared group must be in the data, and every bin hit or listed as a known zero
    declared = []
    for path in args.covergroups:
        with open(path, encoding="utf-8") as handle:
            declared += re.findall(r"^\s*covergroup\s+(\w+)", handle.read(), re.MULTILINE)
    if not declared:
        failures.append("no covergroups declared in " + " ".join(args.covergroups))
    known = read_table(args.known_zero, 2)
    known_used = set()
    say()
    say("Cover points")
    for group in declared:
        group_bins = sorted(name for name in bins if name.split(".")[0] == group)
        if not group_bins:
            failures.append(f"covergroup {group} has no bins in the data")
            say(f"  {group}: FAIL no bins in the data (never built or never constructed)")
            continue
        hit = sum(1 for name in group_bins if bins[name] > 0)
        say(f"  {group}: {hit} of {len(group_bins)} bins hit")
        for name in group_bins:
            note = ""
            if bins[name] == 0:
                reasons = [(number, parts[1]) for number, parts in known if fnmatch.fnmatchcase(name, parts[0])]
                if reasons:
                    known_used.add(reasons[0][0])
                    note = f"  known zero: {reasons[0][1]}"
                else:
                    note = "  FAIL zero hits"
                    failures.append(f"cover point {name} has no hits")
            say(f"    {name:64} {bins[name]:10}{note}")
    for name in sorted(set(bins) - {name for name in bins if name.split(".")[0] in declared}):
        say(f"  bin of an undeclared group: {name} {bins[name]}")
    for number, parts in known:
        if number not in known_used:
            if not any(fnmatch.fnmatchcase(name, parts[0]) for name in bins):
                failures.append(f"{args.known_zero}:{number}: {parts[0]} matches no cover point")
            else:
                say(f"  note: {args.known_zero}:{number}: {parts[0]} is hit now and can leave the list")

    say()
    for text in failures:
        say(f"FAIL {text}")
    say("coverage: " + ("FAILED" if failures else "PASSED"))
    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, UnicodeDecodeError, re.error, subprocess.CalledProcessError) as error:
        print(f"coverage: FAILED: {error}", flush=True)
        sys.exit(1)
