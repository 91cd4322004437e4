#!/usr/bin/env python3
"""Layout summary per unit from the OpenROAD flow's reports."""
import json
import re
import sys
from pathlib import Path

UNITS = ("jd_adc_capture jd_dc_mixer jd_dc_hb1 jd_dc_hb2 jd_dc_mf_8taps jd_phase_demod_1stage "
         "jd_state_streamer jd_gauge_filter jd_trace_packer jd_time_base jd_pps_servo jd_pulse_scheduler "
         "jd_control jd_chirp_gen jd_pc_fft_16 jd_pc_ifft_16 jd_pc_ifft_rotate jd_pc_blocks jd_pc_hmem "
         "jd_pc_product jd_pc_outbuf jd_pc_flags jd_pc_events jd_pc_output").split()
SLACK = re.compile(r"^(WC|BC) (setup|hold)\s+worst\s+(-?[0-9.]+) ps\s+total negative\s+(-?[0-9.]+) ps"
                   r"\s+failing endpoints (\d+)$")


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
    return slacks


def read_version(path):
    """Commit of the layout's source, marked when the tree had local changes"""
    if not path.is_file():
        return "not written"
    lines = path.read_text().splitlines()
    if not lines or not re.fullmatch(r"[0-9a-f]{40}", lines[0]):
        raise ReportError(f"{path.name} has no commit line")
    return lines[0][:7] + ("+changes" if any(line.strip() for line in lines[1:]) else "")


def summarize(build, unit):
    base = build / unit
    logs = base / "logs/asap7" / unit / "base"
    reports = base / "reports/asap7" / unit / "base"
    results = base / "results/asap7" / unit / "base"

    if not base.is_dir():
        raise ReportError("no layout in this build")

    # The flow's detailed route stops before writing its database when a net is unrouted
    routed = (results / "5_2_route.odb").is_file() and (results / "6_final.odb").is_file()
    if not routed:
        raise ReportError("not routed (no 5_2_route.odb or 6_final.odb)")
    (drc,) = read_json(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    cells, macros = read_json(logs / "6_report.json", ["finish__design__instance__count",
                                                        "finish__design__instance__count__macros"])
    slacks = read_slacks(reports / "jd_timing_finish.txt")
    source = read_version(base / "source_version.txt")
    met = drc == 0 and all(value >= 0 for value in slacks.values())
    return [unit, "yes", str(drc)] + [f"{slacks[key]:.1f}" for key in
                                      ("WC setup", "WC hold", "BC setup", "BC hold")] \
        + [str(cells), str(macros), "met" if met else "MISS", source]


def main():
    if len(sys.argv) < 2 or sys.argv[1] in ("-h", "--help"):
        print("usage: pnr_summary.py BUILD_SYN_DIR [UNIT ...]")
        return 2
    build = Path(sys.argv[1])
    units = sys.argv[2:] or UNITS
    header = ["unit", "routed", "DRC", "WC setup", "WC hold", "BC setup", "BC hold", "cells", "macros",
              "result", "source"]
    rows = [header]
    failed = 0
    for unit in units:
        try:
            rows.append(summarize(build, unit))
        except (ReportError, ValueError) as error:
            rows.append([unit, "FAIL", str(error)])
            failed += 1
    for row in rows:
        print("  ".join(f"{cell:>10}" if index else f"{cell:<22}" for index, cell in enumerate(row)))
    missed = sum(1 for row in rows[1:] if row[-2] == "MISS")
    print(f"pnr summary: {len(units) - failed - missed} met, {missed} missed, {failed} without a result")
    return 1 if failed or missed else 0


if __name__ == "__main__":
    sys.exit(main())
