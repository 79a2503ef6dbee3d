#!/usr/bin/env python3
"""Plant files for the top-level testbench."""

import argparse
import json
import os
import sys
from pathlib import Path

import rail_coefs

REPO = Path(__file__).resolve().parents[2]
TRUTH_FILE = REPO / "dv" / "tests" / "cases" / "char_truth.json"
BUILDS = {"large": 16, "small": 8}
VCODE_VOLTS = 0.005


def plant_lines(params, num_events):
    """Return the text lines of one build's plant file."""
    lines = []

    # Energy of each event at Vref, in watts per event per PMU cycle
    clock = params["pmu_clock_hz"]
    for index, energy in enumerate(params["event_energy_pj"][:num_events]):
        lines.append(f"energy {index} {energy * 1e-12 * clock:.9e}")

    # Leakage law
    leak = params["leakage"]
    lines.append(f"leak {leak['p0_w']} {leak['v0_v']} {leak['v_exponent']} "
                 f"{leak['t0_c']} {leak['t_scale_c']}")

    # Op-point table: clocks per PMU cycle in UQ4.12 and the minimum code
    for level, (clocks, volts) in enumerate(
            zip(params["level_clocks_per_cycle"], params["level_volts"])):
        freq = int(round(clocks * 4096))
        vmin = int(round(volts / VCODE_VOLTS))
        lines.append(f"level {level} {freq} {vmin}")
    return lines


def main():
    """Write both builds' plant files."""
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--truth", default=str(TRUTH_FILE))
    args = parser.parse_args()

    build_dir = os.environ.get("MSK_BUILD_DIR")
    if not build_dir:
        print("prepare: MSK_BUILD_DIR is not set")
        return 1
    out_dir = Path(build_dir) / "top"
    out_dir.mkdir(parents=True, exist_ok=True)

    with open(args.truth, encoding="ascii") as source:
        params = json.load(source)
    for build, num_events in BUILDS.items():
        path = out_dir / f"plant_{build}.txt"
        path.write_text("\n".join(plant_lines(params, num_events)) + "\n",
                        encoding="ascii")
        print(f"prepare: wrote {path}")
    path = out_dir / "rail_plant.txt"
    path.write_text("\n".join(rail_coefs.plant_lines()) + "\n", encoding="ascii")
    print(f"prepare: wrote {path}")
    print("prepare: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
