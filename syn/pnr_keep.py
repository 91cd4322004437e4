#!/usr/bin/env python3
"""Copy the reports of finished unit layouts into syn/layouts, where make pnr-summary also reads them."""
import hashlib
import os
import shutil
import sys
from pathlib import Path

# Reports that make pnr-summary reads, and the finish reports a reader may want beside them
KEPT = {
    "logs": ["5_2_route.json", "6_report.json"],
    "reports": ["jd_timing_synth.txt", "jd_timing_cts.txt", "jd_timing_finish.txt", "5_route_drc.rpt",
                "6_finish.rpt", "synth_stat.txt"],
}
DATABASES = ["5_2_route.odb", "6_final.odb"]


def digest(path):
    sha = hashlib.sha1()
    with path.open("rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            sha.update(block)
    return sha.hexdigest()


def copy_report(source, target, prefixes):
    """Copy one text report with the machine's folders named by their variables"""
    text = source.read_text(errors="replace")
    for prefix, name in prefixes:
        text = text.replace(prefix, name)
    target.write_text(text)


def keep(build, unit, store):
    base = build / unit
    folders = {name: base / name / "asap7" / unit / "base" for name in ("logs", "reports", "results")}
    if not base.is_dir():
        raise FileNotFoundError(f"no layout of {unit} in {build}")
    missing = [name for name in DATABASES if not (folders["results"] / name).is_file()]
    if missing:
        raise FileNotFoundError(f"{unit} is not routed, no {' '.join(missing)}")

    # Start from an empty folder, so that no report of an older layout stays
    target = store / unit
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    prefixes = [(str(build.resolve()), "$(BUILD)/syn")]
    if os.environ.get("FLOW_HOME"):
        prefixes.append((str(Path(os.environ["FLOW_HOME"]).resolve()), "$(FLOW_HOME)"))
        prefixes.append((os.environ["FLOW_HOME"].rstrip("/"), "$(FLOW_HOME)"))
    for folder, names in KEPT.items():
        for name in names:
            source = folders[folder] / name
            if not source.is_file():
                raise FileNotFoundError(f"{unit} has no {folder}/{name}")
            copy_report(source, target / name, prefixes)
    shutil.copyfile(base / "source_version.txt", target / "source_version.txt")

    # Record the routed databases by digest and size instead of copying them
    with (target / "databases.txt").open("w") as listing:
        for name in DATABASES:
            path = folders["results"] / name
            listing.write(f"{digest(path)}  {path.stat().st_size}  {name}\n")
    print(f"pnr keep: {unit} copied to {target}")


def main():
    if len(sys.argv) < 3 or sys.argv[1] in ("-h", "--help"):
        print("usage: pnr_keep.py BUILD_SYN_DIR STORE_DIR [UNIT ...]")
        return 2
    build = Path(sys.argv[1])
    store = Path(sys.argv[2])
    units = sys.argv[3:] or sorted(path.name for path in build.iterdir() if path.is_dir())
    failed = 0
    for unit in units:
        try:
            keep(build, unit, store)
        except FileNotFoundError as error:
            print(f"pnr keep: FAIL {error}")
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
