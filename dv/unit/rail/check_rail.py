#!/usr/bin/env python3
"""Rail model outputs against the bit-exact model and SciPy"""

import argparse
import json
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.model.msk_rail_model import (  # noqa: E402
    RAIL_CODE_VOLTS, V_GUARD, Circuit, RailFloat, simulate,
    state_coefficients)
from dv.unit.rail.gen_rail_vectors import (  # noqa: E402
    BUILDS, CASES, VALID_DELAY, RailUnit, read_stim)

LIMIT_MV = 1.0
MAX_REPORTS = 10
failures = []


def fail(text):
    failures.append(text)
    if len(failures) <= MAX_REPORTS:
        print(f"check_rail: MISMATCH {text}")


def read_seen(path):
    """Valid pulses {(cycle, rail): (voltage, droop, margin)} and overflow pulses."""
    pulses = {}
    overflow = set()
    for line in path.read_text().splitlines():
        words = line.split()
        if words[0] == "v":
            cycle, rail, voltage, droop, margin = map(int, words[1:6])
            pulses[(cycle, rail)] = (voltage, droop, margin)
        elif words[0] == "o":
            overflow.add((int(words[1]), int(words[2])))
        else:
            raise ValueError(f"{path}: unknown line {line[:30]}")
    return pulses, overflow


def expected_pulses(rows, cores, rails):
    """Pulses the model gives, keyed like read_seen, and its steps."""
    unit = RailUnit(cores, rails)
    pulses = {}
    overflow = set()
    for index, row in enumerate(rows):
        valid, voltage, droop, margin, flags, _ = unit.cycle(index, row)
        for rail in range(rails):
            if valid[rail]:
                pulses[(index, rail)] = (voltage[rail], droop[rail],
                                         margin[rail])
            if flags[rail]:
                overflow.add((index, rail))
    return pulses, overflow, unit.steps


def compare_exact(case, pulses, overflow, want, want_overflow, last_cycle):
    """Every logged pulse against the model; returns the count compared."""
    compared = 0
    for key in sorted(want):
        if key[0] > last_cycle:
            continue
        if key not in pulses:
            fail(f"{case}: cycle {key[0]} rail {key[1]}: no valid pulse, "
                 f"expected {want[key]}")
            continue
        compared += 1
        if pulses[key] != want[key]:
            fail(f"{case}: cycle {key[0]} rail {key[1]}: voltage, droop, "
                 f"margin {pulses[key]}, expected {want[key]}")
    for key in sorted(set(pulses) - set(want)):
        fail(f"{case}: cycle {key[0]} rail {key[1]}: unexpected valid pulse")
    wanted = {key for key in want_overflow if key[0] <= last_cycle}
    for key in sorted(wanted ^ overflow):
        what = "missing" if key in wanted else "unexpected"
        fail(f"{case}: cycle {key[0]} rail {key[1]}: {what} overflow pulse")
    return compared


def against_scipy(case, entry, rows, steps, pulses, last_cycle):
    """Worst errors in mV of the design, the bit-exact and float64 models."""
    rail = entry["rail"]
    circuit = Circuit(**entry["circuit"])
    mine = [s for s in steps if s["rail"] == rail]
    first = next(k for k, s in enumerate(mine)
                 if s["enable"] and s["cycle"] >= entry["from_cycle"])
    if first == 0 or mine[first - 1]["enable"]:
        raise ValueError(f"{case}: rail {rail} has no disabled step before "
                         "the comparison")
    tail = mine[first - 1:]
    last = next((k for k, s in enumerate(tail) if k and (
        not s["enable"] or s["cycle"] + VALID_DELAY > last_cycle)), len(tail))
    tail = tail[:last]
    cycles = [s["cycle"] for s in tail]
    loads = [rows[c].current[rail] for c in cycles]
    setpoints = [rows[c].vforce[rail] for c in cycles]

    # Start both from the disabled step's state, v = V << 12 and i = 0
    start = tail[0]
    if start["i"] != 0 or start["v"] != setpoints[0] << V_GUARD:
        raise ValueError(f"{case}: rail {rail} starts from v {start['v']}, "
                         f"i {start['i']}")
    v_sim, _ = simulate(circuit, setpoints[0] * RAIL_CODE_VOLTS, 0.0,
                        np.array(loads) / 65536.0,
                        np.array(setpoints) * RAIL_CODE_VOLTS)
    floating = RailFloat(state_coefficients(circuit))
    floating.start(start["v"], 0, loads[0], setpoints[0])

    worst = {"design": (0.0, None), "exact": (0.0, None), "float": (0.0, None)}
    missing = 0
    for k in range(1, len(tail)):
        volts_sim = v_sim[k - 1]
        values = {
            "exact": (tail[k]["v"] >> V_GUARD) * RAIL_CODE_VOLTS,
            "float": floating.step(loads[k], setpoints[k]) * RAIL_CODE_VOLTS,
        }
        seen = pulses.get((cycles[k] + VALID_DELAY, rail))
        if seen is None:
            missing += 1
        else:
            values["design"] = seen[0] * RAIL_CODE_VOLTS
        for name, value in values.items():
            error = abs(value - volts_sim) * 1e3
            if error > worst[name][0]:
                worst[name] = (error, cycles[k])
    return worst, len(tail) - 1, missing, (min(v_sim), max(v_sim))


def check_case(build_dir, case):
    folder = build_dir / "rail" / case
    meta = json.loads((folder / "meta.json").read_text())
    cores, rails = meta["cores"], meta["rails"]
    rows = read_stim(folder / "stim", cores, rails)
    if len(rows) != meta["cycles"]:
        fail(f"{case}: stim holds {len(rows)} cycles, meta {meta['cycles']}")
    seen_path = folder / "seen"
    if not seen_path.is_file():
        fail(f"{case}: no seen file, the simulation did not run")
        return
    pulses, overflow = read_seen(seen_path)
    want, want_overflow, steps = expected_pulses(rows, cores, rails)
    last_cycle = len(rows) - 1
    compared = compare_exact(case, pulses, overflow, want, want_overflow,
                             last_cycle)
    print(f"check_rail: {case}: {compared} valid pulses and "
          f"{len(overflow)} overflow pulses against the bit-exact model")
    if compared == 0:
        fail(f"{case}: no pulse compared")

    case_worst = 0.0
    for entry in meta.get("scipy", []):
        worst, count, missing, (low, high) = against_scipy(
            case, entry, rows, steps, pulses, last_cycle)
        quality = Circuit(**entry["circuit"]).quality
        error, cycle = worst["design"]
        print(f"check_rail: {case} rail {entry['rail']} (Q {quality:.1f}, "
              f"{low:.3f} V to {high:.3f} V): {count} steps, worst "
              f"{error:.4f} mV at cycle {cycle}; bit-exact model "
              f"{worst['exact'][0]:.4f} mV, float64 {worst['float'][0]:.2e} mV")
        if missing:
            fail(f"{case} rail {entry['rail']}: {missing} steps without a "
                 "valid pulse")
        if count == 0:
            fail(f"{case} rail {entry['rail']}: no step compared with SciPy")
        if error > LIMIT_MV:
            fail(f"{case} rail {entry['rail']}: {error:.4f} mV from SciPy at "
                 f"cycle {cycle}, the limit is {LIMIT_MV} mV")
        if worst["exact"][0] > LIMIT_MV:
            fail(f"{case} rail {entry['rail']}: the bit-exact model is "
                 f"{worst['exact'][0]:.4f} mV from SciPy")
        case_worst = max(case_worst, error)
    if meta.get("scipy"):
        print(f"check_rail: {case}: worst {case_worst:.4f} mV from SciPy "
              f"over {len(meta['scipy'])} rails")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    options = parser.parse_args()
    build_dir = Path(os.environ.get("MSK_BUILD_DIR", "build/test"))
    for name in CASES:
        case = f"{name}_{options.build}"
        try:
            check_case(build_dir, case)
        except Exception as error:  # a crash in one case fails the test
            fail(f"{case}: {error!r}")
    print(f"check_rail: {len(failures)} failures")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
