#!/usr/bin/env python3
"""Layout summary per unit from the OpenROAD flow's reports."""
import json
import re
import sys
from pathlib import Path

UNITS = ("jd_adc_capture jd_dc_mixer jd_dc_hb1 jd_dc_hb2 jd_dc_mf_8taps jd_phase_demod_1stage "
         "jd_state_streamer jd_gauge_filter jd_trace_packer jd_time_base jd_pps_servo jd_pulse_scheduler "
         "jd_control jd_chirp_gen jd_pc_fft_16 jd_pc_ifft_16 jd_pc_ifft_rotate jd_pc_blocks jd_pc_hmem "
         "jd_pc_product jd_pc_outbuf jd_pc_flags jd_pc_events jd_pc_output jd_pc_fft_rotate_last "
         "jd_pc_fft_line_512 jd_pc_ifft_line_512").split()
SLACK = re.compile(r"^(WC|BC) (setup|hold)\s+worst\s+(-?[0-9.]+) ps\s+total negative\s+(-?[0-9.]+) ps"
                   r"\s+failing endpoints (\d+)$")
INTERNAL = re.compile(r"^WC setup worst register to register(\s+-?[0-9.]+ ps|: no such path)$")
RESET = re.compile(r"^(WC|BC) (recovery|removal)(?:\s+worst\s+(-?[0-9.]+) ps| (not timed at this stage)"
                   r"| (no such path)| (no asynchronous pins))$")
FEEDTHROUGH = re.compile(r"^input to output paths \d+$")
RESET_CHECKS = ("WC recovery", "WC removal", "BC recovery", "BC removal")
# A netlist without asynchronous set or clear pins has no release to time at them
NO_PINS = "no pins"


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    data = json.loads(path.read_text())
    values = []
    for key in keys:
        if key not in data:
            raise ReportError(f"{path.name} has no {key}")
        values.append(data[key])
    return values


def read_slacks(path):
    """Setup and hold slacks, and the reset's recovery and removal slacks or why they are missing"""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("Design "):
        raise ReportError(f"{path.name} has no title line")
    slacks = {}
    for line in lines[1:5]:
        match = SLACK.match(line)
        if not match:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
        slacks[f"{match[1]} {match[2]}"] = float(match[3])
    if len(slacks) != 4:
        raise ReportError(f"{path.name} lacks a corner or check")

    # Read the rest of the summary, which ends at the count of input to output paths
    reset = {}
    for line in lines[5:]:
        if FEEDTHROUGH.match(line):
            break
        if INTERNAL.match(line):
            continue
        match = RESET.match(line)
        if not match:
            raise ReportError(f"{path.name}: cannot parse '{line}'")
        check = f"{match[1]} {match[2]}"
        if check in reset:
            raise ReportError(f"{path.name} gives {check} twice")
        if match[3] is not None:
            reset[check] = float(match[3])
        elif match[6]:
            reset[check] = NO_PINS
        else:
            reset[check] = "not timed" if match[4] else "no path"
    else:
        raise ReportError(f"{path.name} has no count of input to output paths")

    # Count a report without reset lines as not timing the release
    if not reset:
        reset = dict.fromkeys(RESET_CHECKS, "not timed")
    elif len(reset) != len(RESET_CHECKS):
        raise ReportError(f"{path.name} lacks a corner of recovery or removal")

    # The asynchronous pins are counted once on the netlist, so all four lines must agree
    if NO_PINS in reset.values() and any(value != NO_PINS for value in reset.values()):
        raise ReportError(f"{path.name} has asynchronous pins for some reset lines only")
    return slacks, reset


def worst_reset(reset, check):
    """Worst slack of one reset check over both corners, or why it has none"""
    values = [reset[f"{corner} {check}"] for corner in ("WC", "BC")]
    for reason in ("not timed", "no path"):
        if reason in values:
            return reason
    if NO_PINS in values:
        return NO_PINS
    return min(values)


def read_version(path):
    """Commit of the layout's source, marked when the tree had local changes"""
    if not path.is_file():
        return "not written"
    lines = path.read_text().splitlines()
    if not lines or not re.fullmatch(r"[0-9a-f]{40}", lines[0]):
        raise ReportError(f"{path.name} has no commit line")
    return lines[0][:7] + ("+changes" if any(line.strip() for line in lines[1:]) else "")


def read_databases(path):
    """Names of the routed databases that a kept copy lists by digest"""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    names = set()
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3 or not re.fullmatch(r"[0-9a-f]{40}", fields[0]) or not fields[1].isdigit():
            raise ReportError(f"{path.name}: cannot parse '{line}'")
        names.add(fields[2])
    return names


def read_layout(unit, route, report, timing, version, origin):
    """One row from the route and finish metrics, the finish timing and the source commit"""
    (drc,) = read_json(route, ["detailedroute__route__drc_errors"])
    cells, macros = read_json(report, ["finish__design__instance__count",
                                       "finish__design__instance__count__macros"])
    slacks, reset = read_slacks(timing)
    source = read_version(version)
    release = [worst_reset(reset, check) for check in ("recovery", "removal")]
    met = drc == 0 and all(value >= 0 for value in slacks.values()) \
        and all(value == NO_PINS or (isinstance(value, float) and value >= 0) for value in release)
    return [unit, "yes", str(drc)] + [f"{slacks[key]:.1f}" for key in
                                      ("WC setup", "WC hold", "BC setup", "BC hold")] \
        + [value if isinstance(value, str) else f"{value:.1f}" for value in release] \
        + [str(cells), str(macros), "met" if met else "MISS", source, origin]


def summarize_build(build, unit):
    base = build / unit
    logs = base / "logs/asap7" / unit / "base"
    reports = base / "reports/asap7" / unit / "base"
    results = base / "results/asap7" / unit / "base"

    # The flow's detailed route stops before writing its database when a net is unrouted
    routed = (results / "5_2_route.odb").is_file() and (results / "6_final.odb").is_file()
    if not routed:
        raise ReportError("not routed (no 5_2_route.odb or 6_final.odb)")
    return read_layout(unit, logs / "5_2_route.json", logs / "6_report.json", reports / "jd_timing_finish.txt",
                       base / "source_version.txt", "build")


def summarize_kept(kept, unit):
    base = kept / unit
    if not {"5_2_route.odb", "6_final.odb"} <= read_databases(base / "databases.txt"):
        raise ReportError("kept copy lists no 5_2_route.odb or 6_final.odb")
    return read_layout(unit, base / "5_2_route.json", base / "6_report.json", base / "jd_timing_finish.txt",
                       base / "source_version.txt", "kept")


def summarize(build, kept, unit):
    """A routed layout in the build folder first, then the kept copy of the reports"""
    base = build / unit
    results = base / "results/asap7" / unit / "base"
    if (results / "6_final.odb").is_file() or not (kept and (kept / unit).is_dir()):
        if not base.is_dir():
            raise ReportError("no layout in this build" + (" and no kept copy" if kept else ""))
        return summarize_build(build, unit)
    return summarize_kept(kept, unit)


def main():
    args = sys.argv[1:]
    if not args or args[0] in ("-h", "--help"):
        print("usage: pnr_summary.py BUILD_SYN_DIR [--kept KEPT_DIR] [UNIT ...]")
        return 2
    build = Path(args.pop(0))
    kept = None
    if args[:1] == ["--kept"]:
        if len(args) < 2:
            print("pnr summary: --kept needs a folder")
            return 2
        kept = Path(args[1])
        args = args[2:]
    units = args or UNITS
    header = ["unit", "routed", "DRC", "WC setup", "WC hold", "BC setup", "BC hold", "recovery", "removal",
              "cells", "macros", "result", "source", "from"]
    rows = [header]
    failed = 0
    for unit in units:
        try:
            rows.append(summarize(build, kept, unit))
        except (ReportError, ValueError) as error:
            rows.append([unit, "FAIL", str(error)])
            failed += 1
    for line in rows:
        print("  ".join(f"{cell:>10}" if index else f"{cell:<22}" for index, cell in enumerate(line)))
    missed = sum(1 for line in rows[1:] if len(line) > 3 and line[-3] == "MISS")

    # Name the layouts whose reset release was not timed, which count as missed
    for line in rows[1:]:
        if len(line) > 3 and "not timed" in line[7:9]:
            print(f"pnr summary: {line[0]} missed, the release of rst_ni was not timed (its finish report gives"
                  f" no recovery or removal slack)")
        elif len(line) > 3 and "no path" in line[7:9]:
            print(f"pnr summary: {line[0]} missed, its finish report found no recovery or removal path")
        elif len(line) > 3 and NO_PINS in line[7:9]:
            print(f"pnr summary: {line[0]} has no asynchronous set or clear pin, so its finish report times no"
                  f" recovery or removal")
    print(f"pnr summary: {len(units) - failed - missed} met, {missed} missed, {failed} without a result")
    return 1 if failed or missed else 0


if __name__ == "__main__":
    sys.exit(main())
