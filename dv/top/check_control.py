#!/usr/bin/env python3
"""Offline check of the control path seen by the top-level tests."""

import argparse
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import msk_control_model as cm  # noqa: E402


def parse(path):
    """Return the allocations, events and sequencer settings of one log."""
    periods = {}
    events = []
    op_vmin = None
    slew = settle = None
    num_cores = 0
    with open(path, encoding="ascii") as source:
        for line in source:
            words = line.split()
            if not words:
                continue
            kind = words[0]
            if kind == "build":
                num_cores = int(words[3])
            elif kind == "optable":
                op_vmin = [int(w) for w in words[1:]]
            elif kind == "seqcfg":
                slew = int(words[2])
                settle = int(words[4])
            elif kind == "reset":
                events.append((int(words[1]), "reset", 0, 0))
            elif kind == "event":
                events.append((int(words[1]), words[2], int(words[3]),
                               int(words[4])))
            elif kind == "period":
                periods.setdefault(int(words[1]), {})["grant"] = int(words[3])
            elif kind in ("railbudget", "budget", "thermbudget"):
                entry = periods.setdefault(int(words[1]), {})
                entry.setdefault(kind, {})[int(words[2])] = int(words[3])
    return num_cores, periods, events, op_vmin, slew, settle


def check_log(path):
    """Return (allocations checked, events, faults) for one log."""
    num_cores, periods, events, op_vmin, slew, settle = parse(path)
    faults = []
    checked = 0
    for index, entry in sorted(periods.items()):
        if "grant" not in entry or "budget" not in entry:
            continue
        rails = [entry["railbudget"][r]
                 for r in sorted(entry.get("railbudget", {}))]
        # Cores whose budget was not read count as 0, so sums are partial
        budget = [entry["budget"].get(c, 0) for c in range(num_cores)]
        thermal = [entry.get("thermbudget", {}).get(c)
                   for c in range(num_cores)]
        for text in cm.check_budgets(entry["grant"], rails, thermal, budget):
            faults.append(f"period {index}: {text}")
        checked += 1
    if events and op_vmin is None:
        faults.append("device events logged with no op-point table")
    elif events:
        faults += cm.check_sequence(events, op_vmin, num_cores, slew or 0,
                                    settle or 0)
    return checked, len(events), faults


def main():
    """Check the logs of the named tests."""
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="+", help="test names, as logged")
    args = parser.parse_args()

    build_dir = os.environ.get("MSK_BUILD_DIR")
    if not build_dir:
        print("check_control: MSK_BUILD_DIR is not set")
        return 1
    failed = False
    for test in args.tests:
        paths = sorted((Path(build_dir) / "top").glob(f"{test}_*.log"))
        if not paths:
            print(f"check_control: no log of test {test}")
            failed = True
            continue
        for path in paths:
            checked, count, faults = check_log(path)
            print(f"check_control: {path.name}: {checked} allocations, "
                  f"{count} device events, {len(faults)} faults")
            for text in faults[:20]:
                print(f"check_control: FAIL {text}")
            if faults or count == 0:
                failed = True
    print("check_control: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
