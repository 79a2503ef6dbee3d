#!/usr/bin/env python3
"""Layout figures of every unit run by make pnr"""

import argparse
import hashlib
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
NETS = re.compile(r"^nets (\d+) routed (\d+)$")
CORNER = re.compile(r"^corner (\w+) setup (-?[\d.]+) hold (-?[\d.]+)$")
CELLS = re.compile(r"^cells (\d+) area ([\d.]+)$")
DRC_COUNT = re.compile(r"^violation type:", re.I)
DRC_DETAIL = re.compile(r"^\s+\S|^(srcs|comment|bbox)\b", re.I)


class ReportError(Exception):
    pass


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"no report {path}")
    figures = {"corners": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if match := NETS.match(line):
            figures["nets"], figures["routed"] = int(match[1]), int(match[2])
        elif match := CORNER.match(line):
            figures["corners"][match[1]] = (float(match[2]), float(match[3]))
        elif match := CELLS.match(line):
            figures["cells"], figures["area"] = int(match[1]), float(match[2])
        else:
            raise ReportError(f"{path}:{number}: line not understood: {line!r}")
    for key in ("nets", "cells"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    if not figures["corners"]:
        raise ReportError(f"{path}: no corner lines")
    return figures


def count_drc(path):
    # Count the router's violations; its report is empty when there are none
    if not path.is_file():
        raise ReportError(f"no router DRC report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if DRC_COUNT.match(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: line not understood: {line.strip()!r}")
    return count


def digest(file_list, inputs):
    # Hash the file list, every source it names and the shared layout inputs
    sha = hashlib.sha256(file_list.read_bytes())
    sources = [word for line in file_list.read_text().splitlines()
               for word in line.split("//")[0].split() if not word.startswith(("-", "+"))]
    for path in sources + [str(p) for p in inputs]:
        sha.update(path.encode() + b"\0" + Path(path).read_bytes())
    return sha.hexdigest()


def check_fresh(unit_dir, inputs):
    # The run must come from today's file list, sources and layout inputs
    stamp = unit_dir / "inputs.sha256"
    current = unit_dir / "current.f"
    if not stamp.is_file():
        raise ReportError(f"no input stamp {stamp}")
    if not current.is_file():
        raise ReportError(f"no current file list {current}")
    if current.read_text() != (unit_dir / "unit.f").read_text():
        raise ReportError("stale report, the unit's sources or parameters changed since its run")
    if stamp.read_text().strip() != digest(current, inputs):
        raise ReportError("stale report, a source or layout input changed since its run")
    return stamp.stat().st_mtime


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--layout-dir", type=Path, required=True)
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--inputs", nargs="+", type=Path, default=[],
                        help="layout inputs shared by every unit, such as the config and the SDC")
    parser.add_argument("--stamp", metavar="UNIT",
                        help="record the inputs of a run that is about to start, instead of reporting")
    parser.add_argument("units", nargs="*")
    args = parser.parse_args()

    if args.stamp:
        unit_dir = args.layout_dir / args.stamp
        (unit_dir / "inputs.sha256").write_text(digest(unit_dir / "unit.f", args.inputs) + "\n")
        return
    if not args.units:
        parser.error("no units")

    failed = []
    header = f"{'unit':<15} {'nets':>7} {'routed':>7} {'DRC':>5}"
    for corner in args.corners:
        header += f" {corner + ' setup':>10} {corner + ' hold':>9}"
    header += f" {'area um2':>10} {'cells':>7}  verdict"
    print(header)
    for unit in args.units:
        reports = args.layout_dir / unit / "flow" / "reports" / PLATFORM / unit / VARIANT
        try:
            started = check_fresh(args.layout_dir / unit, args.inputs)
            figures = read_figures(reports / "figures.txt")
            drc = count_drc(reports / "5_route_drc.rpt")
            for report in (reports / "figures.txt", reports / "5_route_drc.rpt"):
                if report.stat().st_mtime < started:
                    raise ReportError(f"stale report {report}, older than the run")
            missing = [c for c in args.corners if c not in figures["corners"]]
            if missing:
                raise ReportError(f"{reports / 'figures.txt'}: no figures for corner {' '.join(missing)}")
        except ReportError as error:
            print(f"{unit:<15} FAILED, {error}")
            failed.append(unit)
            continue

        # Judge the run
        misses = []
        if figures["routed"] != figures["nets"]:
            misses.append(f"{figures['nets'] - figures['routed']} nets unrouted")
        if drc:
            misses.append(f"{drc} DRC violations")
        line = f"{unit:<15} {figures['nets']:>7} {figures['routed']:>7} {drc:>5}"
        for corner in args.corners:
            setup, hold = figures["corners"][corner]
            line += f" {setup:>10.1f} {hold:>9.1f}"
            if setup < 0:
                misses.append(f"setup at {corner}")
            if hold < 0:
                misses.append(f"hold at {corner}")
        line += f" {figures['area']:>10.1f} {figures['cells']:>7}"
        line += "  met" if not misses else "  missed: " + ", ".join(misses)
        print(line)
        if misses:
            failed.append(unit)

    print("Slack in ps at 450 MHz (2222 ps).")
    if failed:
        print(f"pnr: FAILED for {' '.join(failed)}")
        sys.exit(1)
    print("pnr: every unit routed with no DRC violation and no negative slack")


if __name__ == "__main__":
    main()
