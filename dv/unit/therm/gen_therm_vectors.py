#!/usr/bin/env python3
"""Thermal manager test vectors"""

import argparse
import os
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.model.msk_thermal_model import (  # noqa: E402
    ThermalConfig, ThermalModel)

BUILDS = {"large": 64, "small": 16}
RESET_CYCLES = 3


def pack(values, width):
    """Hex string of the fields concatenated with index 0 lowest."""
    flat = np.asarray(values).reshape(-1)
    total = 0
    for index, value in enumerate(flat):
        value = int(value)
        if value < 0 or value >= 1 << width:
            raise ValueError(f"value {value} does not fit {width} bits")
        total |= value << (index * width)
    return f"{total:0{(len(flat) * width + 3) // 4}x}"


class Stimulus:
    """Per-cycle inputs of one case."""

    def __init__(self, cores, rng):
        self.cores = cores
        self.rng = rng
        self.rows = []
        self.cfg = ThermalConfig(filt_shift=2, trip_limit=1023,
                                 trip_level=15, crit_limit=1023,
                                 hot_level=15, hot_hold=0)
        self.hot = 0

    def cycle(self, rst_n=1, valid=None, code=None, delay=1, warm_rst=0,
              **fields):
        """Append one cycle; fields update the configuration from it on."""
        hot = fields.pop("ext_hot", None)
        if hot is not None:
            self.hot = int(hot)
        self.cfg = replace(self.cfg, **fields)
        if valid is None:
            valid = np.zeros(self.cores, dtype=np.int64)
        if code is None:
            code = self.rng.integers(0, 1024, self.cores)
        self.rows.append((int(rst_n), np.asarray(valid, dtype=np.int64),
                          np.asarray(code, dtype=np.int64), self.hot,
                          int(delay), self.cfg, int(warm_rst)))

    def idle(self, count, **fields):
        """Cycles without samples."""
        for _ in range(count):
            self.cycle(**fields)
            fields = {}

    def reset(self, count, warm_rst=0, **fields):
        """Reset cycles with random traffic on the inputs.

        warm_rst high makes them a reset of the block alone. fields update
        the configuration from the first of them on.
        """
        for _ in range(count):
            self.cycle(rst_n=0, valid=self.rng.integers(0, 2, self.cores),
                       warm_rst=warm_rst, **fields)
            fields = {}

    def samples(self, count, low, high, chance=0.5, **fields):
        """Random samples between low and high on random cores."""
        for _ in range(count):
            valid = (self.rng.random(self.cores) < chance).astype(np.int64)
            code = self.rng.integers(low, high + 1, self.cores)
            self.cycle(valid=valid, code=code, **fields)
            fields = {}


def expected(stim, late):
    """Run the model over the stimulus; late delays the hot input."""
    model = ThermalModel(stim.cores)
    lines = []
    previous_hot = 0
    for index, (rst_n, valid, code, hot, _, cfg, warm) in enumerate(stim.rows):
        hot_in = previous_hot if late else hot
        previous_hot = hot
        out = model.step(rst_n, code, valid, hot_in, cfg, warm_rst=warm)
        lines.append(" ".join([
            "0" if index == 0 else "1",
            pack(out.temp, 10),
            pack(out.trip.astype(np.int64), 1),
            pack(out.cap, 4),
            pack(out.trip_set.astype(np.int64), 1),
            f"{out.ext_hot:x}", f"{out.ext_hot_set:x}",
            f"{out.critical:x}", f"{out.critical_set:x}",
        ]))
    return lines


def write_case(stim, folder):
    """Write stim, exp and exp_late.

    stim has one line per cycle: rst_n valid temp_code ext_hot ext_delay
    filt_shift trip_limit trip_level crit_limit hot_level hot_hold warm_rst.
    exp and exp_late have check temp trip cap trip_set ext_hot ext_hot_set
    critical critical_set, exp_late with the hot input seen one cycle late.
    """
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "stim", "w", encoding="ascii") as out:
        for rst_n, valid, code, hot, delay, cfg, warm in stim.rows:
            out.write(" ".join([
                f"{rst_n:x}", pack(valid, 1), pack(code, 10), f"{hot:x}",
                f"{delay:x}", f"{cfg.filt_shift:x}",
                f"{cfg.trip_limit:03x}", f"{cfg.trip_level:x}",
                f"{cfg.crit_limit:03x}", f"{cfg.hot_level:x}",
                f"{cfg.hot_hold:04x}", f"{warm:x}",
            ]) + "\n")
    for name, late in (("exp", False), ("exp_late", True)):
        with open(folder / name, "w", encoding="ascii") as out:
            out.write("\n".join(expected(stim, late)) + "\n")


def case_filter(stim):
    """Random samples at every shift, first samples and sparse strobes."""
    stim.reset(RESET_CYCLES)
    stim.samples(5, 0, 1022, chance=0.3, filt_shift=0)
    for shift in range(8):
        stim.samples(120, 0, 1022, chance=0.6, filt_shift=shift)
        stim.samples(40, 1000, 1022, chance=0.9)
        stim.samples(40, 0, 20, chance=0.9)
    stim.samples(200, 0, 1022, chance=0.5, filt_shift=7)
    for _ in range(200):
        stim.samples(1, 0, 1022, chance=0.5,
                     filt_shift=int(stim.rng.integers(0, 8)))


def case_trip(stim):
    """Trip entry and exit, level changes and limit writes at a crossing."""
    cores = stim.cores
    stim.reset(RESET_CYCLES)

    # Limit of 0 trips every core, sampled or not
    stim.idle(4, trip_limit=0, trip_level=3)
    stim.idle(4, trip_limit=1023)

    # Ramp up through the limit and back down
    stim.idle(1, filt_shift=1, trip_limit=400, trip_level=6)
    for step in range(60):
        stim.cycle(valid=np.ones(cores), code=np.full(cores, 300 + 4 * step))
    stim.idle(3, trip_level=2)
    for step in range(60):
        stim.cycle(valid=np.ones(cores), code=np.full(cores, 540 - 5 * step))
    stim.idle(4)

    # Each core crosses in the cycle the limit is rewritten
    stim.idle(1, filt_shift=0, trip_limit=500, trip_level=5)
    stim.cycle(valid=np.ones(cores), code=np.full(cores, 499))
    stim.idle(1)
    stim.cycle(valid=np.ones(cores), code=np.full(cores, 500))
    stim.cycle(trip_limit=501)
    stim.idle(3)
    stim.cycle(valid=np.ones(cores), code=np.full(cores, 520))
    stim.cycle(trip_limit=530)
    stim.cycle(trip_limit=520)
    stim.idle(3)
    stim.cycle(valid=np.ones(cores), code=np.full(cores, 100),
               trip_limit=90)
    stim.cycle(trip_limit=101)
    stim.idle(4, trip_level=0)

    # Per-core crossings at random limits
    for _ in range(6):
        limit = int(stim.rng.integers(50, 1000))
        stim.samples(80, max(limit - 60, 0), min(limit + 60, 1022),
                     chance=0.7, trip_limit=limit,
                     trip_level=int(stim.rng.integers(0, 16)),
                     filt_shift=int(stim.rng.integers(0, 4)))


def case_critical(stim):
    """Critical latch until reset, with cooler samples after it."""
    cores = stim.cores
    stim.reset(RESET_CYCLES)
    stim.samples(20, 100, 600, crit_limit=800, trip_limit=700,
                 trip_level=4, hot_level=9)

    # A hot code without its strobe does nothing
    stim.cycle(valid=np.zeros(cores), code=np.full(cores, 1000))
    stim.idle(3)

    # One core reaches the limit exactly
    valid = np.zeros(cores)
    valid[cores // 2] = 1
    stim.cycle(valid=valid, code=np.full(cores, 800))
    stim.samples(30, 0, 200)
    stim.samples(10, 850, 1000)
    stim.idle(5, crit_limit=1023)

    # Reset clears it, then several cores at once
    stim.reset(2)
    stim.samples(10, 100, 300, crit_limit=600)
    stim.cycle(valid=np.ones(cores), code=np.full(cores, 700))
    stim.idle(4)
    stim.reset(1)
    stim.idle(4, crit_limit=0)
    stim.cycle(valid=np.eye(1, cores, 0).reshape(-1), code=np.zeros(cores))
    stim.idle(6)


def case_critical_warm(stim):
    """Critical shutdown through resets of the block alone (thermal chapter, Reset)."""
    cores = stim.cores
    hot_core = cores // 2 + 1
    hot_valid = np.eye(1, cores, hot_core).reshape(-1)
    crit_code = np.full(cores, 0x280)
    # Register reset values, which the fields take in every reset
    reset_fields = {"filt_shift": 2, "trip_limit": 1023, "trip_level": 0,
                    "crit_limit": 1023, "hot_level": 0, "hot_hold": 0}
    stim.reset(RESET_CYCLES, **reset_fields)

    # THERM_CRIT = 0x258 (110 C), one core reports 0x280 (120 C), then cooler
    stim.samples(20, 100, 500, crit_limit=0x258, trip_limit=700,
                 trip_level=4, hot_level=9)
    stim.cycle(valid=hot_valid, code=crit_code)
    stim.samples(40, 100, 500)

    # Six cycles of a reset of the block alone with the hot core still
    # sampled, then THERM_CRIT written again and the core reporting every
    # 64 cycles: the shutdown stays, with no second critical_set
    stim.reset(6, warm_rst=1, **reset_fields)
    for index in range(4):
        fields = {"crit_limit": 0x258} if index == 0 else {}
        stim.cycle(valid=hot_valid, code=crit_code, **fields)
        stim.samples(63, 100, 500, chance=0.2)

    # The limit left at its reset value, a one-cycle reset of the block
    # alone, cooler samples: still latched
    stim.reset(1, warm_rst=1, **reset_fields)
    stim.samples(30, 0, 600)

    # A power-on reset clears it, also when warm_rst rises after its first
    # cycle
    stim.reset(1, warm_rst=0, **reset_fields)
    stim.reset(2, warm_rst=1)
    stim.samples(10, 100, 500)

    # No sample is compared in a reset of the block alone: critical codes
    # in every reset cycle, then the first critical sample after it
    stim.cycle(crit_limit=0x258)
    for _ in range(4):
        stim.cycle(rst_n=0, warm_rst=1, valid=np.ones(cores), code=crit_code)
    stim.samples(3, 100, 500)
    stim.cycle(valid=hot_valid, code=crit_code)
    stim.samples(10, 100, 500)

    # A critical sample in the last cycle before a reset of the block alone
    stim.reset(2, **reset_fields)
    stim.samples(5, 100, 500, crit_limit=0x258)
    stim.cycle(valid=hot_valid, code=crit_code)
    stim.reset(3, warm_rst=1, **reset_fields)
    stim.samples(10, 100, 500)
    stim.reset(2, **reset_fields)
    stim.samples(6, 100, 500)


def case_hot(stim, delays=False):
    """External hot pulses, holds and re-rises during the hold."""
    stim.reset(RESET_CYCLES)
    rng = stim.rng

    def drive(value, count, **fields):
        for _ in range(count):
            delay = int(rng.integers(1, 10)) if delays else 1
            stim.cycle(ext_hot=value, delay=delay, **fields)
            fields = {}

    drive(0, 4, hot_level=7, hot_hold=0)
    for length, hold in ((2, 0), (3, 1), (5, 5), (40, 17), (2, 300),
                         (1, 0), (1, 6), (8, 1000)):
        drive(1, length, hot_hold=hold)
        drive(0, hold + 8)

    # Re-rise while the hold counter runs
    drive(1, 4, hot_hold=30, hot_level=2)
    drive(0, 12)
    drive(1, 3)
    drive(0, 40)

    # Level change while active, and hold rewritten while counting
    drive(1, 6, hot_level=11)
    drive(0, 5, hot_level=1)
    drive(0, 3, hot_hold=2)
    drive(0, 40)
    for _ in range(30):
        drive(int(rng.integers(0, 2)), int(rng.integers(1, 12)),
              hot_hold=int(rng.integers(0, 20)),
              hot_level=int(rng.integers(0, 16)))
    drive(0, 40)


def case_hot_async(stim):
    """External hot moved off the clock edge."""
    case_hot(stim, delays=True)


def case_reset(stim):
    """Reset in mid-traffic: samples, trips, holds and critical.

    The resets alternate between power-on resets and resets of the block
    alone.
    """
    rng = stim.rng
    stim.reset(RESET_CYCLES)
    for round_index in range(8):
        stim.samples(int(rng.integers(10, 60)), 200, 900, chance=0.6,
                     trip_limit=int(rng.integers(300, 800)),
                     trip_level=int(rng.integers(0, 16)),
                     crit_limit=1000 if round_index % 3 else 850,
                     hot_level=int(rng.integers(0, 16)),
                     hot_hold=int(rng.integers(0, 40)),
                     filt_shift=int(rng.integers(0, 8)),
                     ext_hot=int(rng.integers(0, 2)))
        stim.reset(int(rng.integers(1, 4)), warm_rst=round_index % 2)
        stim.samples(3, 200, 900, ext_hot=0)


def case_random(stim, cycles=3000):
    """Random traffic on every input."""
    rng = stim.rng
    stim.reset(RESET_CYCLES)
    for cycle in range(cycles):
        fields = {}
        if rng.random() < 0.02:
            fields["trip_limit"] = int(rng.integers(200, 900))
        if rng.random() < 0.02:
            fields["trip_level"] = int(rng.integers(0, 16))
        if rng.random() < 0.02:
            fields["hot_level"] = int(rng.integers(0, 16))
        if rng.random() < 0.01:
            fields["hot_hold"] = int(rng.integers(0, 100))
        if rng.random() < 0.01:
            fields["filt_shift"] = int(rng.integers(0, 8))
        if rng.random() < 0.03:
            fields["ext_hot"] = 1 - stim.hot
        fields["crit_limit"] = 1000
        if cycle % 997 == 500:
            stim.reset(2)
        stim.samples(1, 0, 1010, chance=0.3, **fields)


CASES = {
    "filter": case_filter,
    "trip": case_trip,
    "critical": case_critical,
    "critical_warm": case_critical_warm,
    "hot": case_hot,
    "hot_async": case_hot_async,
    "reset": case_reset,
    "random_s1": case_random,
    "random_s2": case_random,
}
SEEDS = {"filter": 21, "trip": 22, "critical": 23, "critical_warm": 27,
         "hot": 24, "hot_async": 25, "reset": 26, "random_s1": 301,
         "random_s2": 302}


def main():
    """Write every case for both builds."""
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", help="output folder (default "
                        "$MSK_BUILD_DIR/therm)")
    args = parser.parse_args()
    if args.out:
        out_dir = Path(args.out)
    elif os.environ.get("MSK_BUILD_DIR"):
        out_dir = Path(os.environ["MSK_BUILD_DIR"]) / "therm"
    else:
        print("gen_therm_vectors: MSK_BUILD_DIR is not set and no --out given")
        return 1
    for build, cores in BUILDS.items():
        for name, case in CASES.items():
            stim = Stimulus(cores, np.random.default_rng(SEEDS[name]))
            case(stim)
            write_case(stim, out_dir / f"{name}_{build}")
            print(f"gen_therm_vectors: {name}_{build}: "
                  f"{len(stim.rows)} cycles")
    print("gen_therm_vectors: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
