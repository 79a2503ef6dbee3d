#!/usr/bin/env python3
"""Ramp limiter model checks"""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.unit.ramp.ramp_model import (  # noqa: E402
    RESET_TOKENS, RampConfig, RampInputs, RampModel, latency_bound,
    request_bound)

CORES = 16
RAILS = 2
failures = []


def check(name, condition, detail=""):
    """Record and print one check."""
    print(f"test_ramp_model: {name}: {'ok' if condition else 'FAILED'} "
          f"{detail}")
    if not condition:
        failures.append(name)


class Bench:
    """Requesters that follow the handshake around the model."""

    def __init__(self, cfg=None):
        self.model = RampModel(CORES, RAILS)
        self.cfg = cfg or RampConfig()
        self.req = [[0] * CORES for _ in range(3)]
        self.full = [[0] * CORES for _ in range(3)]
        self.from_level = [[0] * CORES for _ in range(3)]
        self.to_level = [[0] * CORES for _ in range(3)]
        self.grants = []
        self.outputs = []
        self.cycle = 0
        self.rst_n = 0
        self.step()
        self.rst_n = 1

    def raise_request(self, kind, core, to_level=0, from_level=0, full=0):
        self.req[kind][core] = 1
        self.to_level[kind][core] = to_level
        self.from_level[kind][core] = from_level
        self.full[kind][core] = full

    def step(self, count=1):
        for _ in range(count):
            inputs = RampInputs(
                rst_n=self.rst_n, req=[list(r) for r in self.req],
                from_level=[list(r) for r in self.from_level],
                to_level=[list(r) for r in self.to_level],
                full=[list(r) for r in self.full], cfg=self.cfg)
            out = self.model.cycle(inputs)
            self.outputs.append(out)
            for kind in range(3):
                for core in range(CORES):
                    if out.grant[kind][core]:
                        self.grants.append((self.cycle, kind, core))
                        self.req[kind][core] = 0
            self.cycle += 1


def test_single():
    """A lone request is granted five cycles after it is raised."""
    bench = Bench()
    start = bench.cycle
    bench.raise_request(1, 3)
    bench.step(12)
    check("shortest latency", bench.grants == [(start + 5, 1, 3)],
          f"({bench.grants})")
    hold = [out.hold[3] for out in bench.outputs[start:start + 7]]
    check("hold until the grant cycle", hold == [1, 1, 1, 1, 1, 0, 0],
          f"({hold})")
    waiting = [out.waiting[0] for out in bench.outputs[start:start + 8]]
    check("waiting one cycle late", waiting == [0, 1, 1, 1, 1, 1, 0, 0],
          f"({waiting})")
    longest = [out.longest[0] for out in bench.outputs[start + 5:start + 9]]
    check("longest wait two cycles after the grant", longest == [0, 0, 5, 5],
          f"({longest})")


def test_round_robin():
    """One grant every three cycles, in index order from the pointer."""
    bench = Bench()
    start = bench.cycle
    for core in (7, 2):
        bench.raise_request(0, core)
    bench.raise_request(2, 1)
    bench.raise_request(1, 9)
    bench.step(20)
    order = [(t - start, k, c) for t, k, c in bench.grants]
    check("order and spacing",
          order == [(5, 0, 2), (5, 1, 9), (8, 0, 7), (11, 2, 1)],
          f"({order})")

    # The pointer sits after the last grant, so a lower index waits its turn
    bench.raise_request(0, 0)
    bench.raise_request(2, 4)
    start = bench.cycle
    bench.step(12)
    order = [(t - start, k, c) for t, k, c in bench.grants[4:]]
    check("pointer after the last grant", order == [(5, 2, 4), (8, 0, 0)],
          f"({order})")


def test_bucket():
    """Charge, refill and a step larger than the bucket."""
    cfg = RampConfig(max=15, size=1000, rate=10, time=0,
                     steps=[0, 300, 600, 2000] + [0] * 12)
    bench = Bench(cfg)
    bench.step(3)
    tokens = [out.tokens[0] for out in bench.outputs[1:4]]
    check("reset fills the bucket, refill saturates at the size",
          tokens == [RESET_TOKENS, 1000, 1000], f"({tokens})")

    start = bench.cycle
    bench.raise_request(0, 0, to_level=2, from_level=0)
    bench.raise_request(0, 1, to_level=2, from_level=1)
    bench.step(12)
    order = [(t - start, c) for t, _, c in bench.grants]
    tokens = [out.tokens[0] for out in bench.outputs[start:start + 12]]
    check("two grants", order == [(5, 0), (8, 1)], f"({order})")
    check("charged at the end of the cycle before the grant",
          tokens[4] == 1000 and tokens[5] == 410 and tokens[8] == 140,
          f"({tokens})")

    # Full step of level 3 exceeds the size: waits for a full bucket
    bench.step(100)
    start = bench.cycle
    bench.raise_request(2, 2, to_level=3, full=1)
    bench.step(6)
    granted = [t for t, k, c in bench.grants if (k, c) == (2, 2)]
    check("large step granted when full", granted == [start + 5],
          f"({granted})")
    tokens = [out.tokens[0] for out in bench.outputs[start + 5:start + 6]]
    check("large step empties the bucket", tokens == [10], f"({tokens})")

    # A step of 300 then waits for the refill
    start = bench.cycle
    bench.raise_request(2, 3, to_level=1, full=1)
    bench.step(40)
    granted = [t - start for t, k, c in bench.grants if (k, c) == (2, 3)]
    check("waits for enough tokens", granted == [31], f"({granted})")


def test_slots():
    """A slot is held for TIME cycles after the grant."""
    cfg = RampConfig(max=1, time=10)
    bench = Bench(cfg)
    start = bench.cycle
    bench.raise_request(0, 0)
    bench.raise_request(0, 1)
    bench.step(30)
    order = [t - start for t, _, _ in bench.grants]
    active = [out.active[0] for out in bench.outputs[start + 4:start + 17]]
    check("second grant after the slot frees", order == [5, 18],
          f"({order})")
    check("slot in use for TIME cycles",
          active == [0] + [1] * 10 + [0, 0], f"({active})")
    check("zero limit counts as one",
          latency_bound(replace(cfg, max=0)) == latency_bound(cfg))


def test_reset():
    """A request held through reset is a candidate from the third cycle."""
    bench = Bench()
    bench.raise_request(1, 12)
    bench.rst_n = 0
    bench.step(3)
    bench.rst_n = 1
    start = bench.cycle
    bench.step(10)
    check("granted five cycles after reset", bench.grants == [(start + 5, 1,
                                                               12)],
          f"({bench.grants})")
    longest = bench.outputs[start + 7].longest[1]
    check("wait counted from the first cycle after reset", longest == 5,
          f"({longest})")


def test_bound():
    """The bound with the reset values is 74 cycles."""
    check("reset bound", latency_bound(RampConfig()) == 74,
          f"({latency_bound(RampConfig())})")
    bench = Bench()
    start = bench.cycle
    for kind in range(3):
        for core in range(8):
            bench.raise_request(kind, core)
    bench.step(100)
    last = max(t for t, _, _ in bench.grants) - start
    check("burst within the bound", len(bench.grants) == 24 and last <= 74,
          f"(last grant after {last} cycles)")


STARVE_CFG = dict(max=15, size=0x10_0000, rate=0x1000, time=0,
                  steps=[0x4000, 0xF_0000] + [0] * 14)


def starve(cfg, cycles):
    """Seven small requesters raised again at once, then one large wake.

    Returns the wait of the large request, or None if it was not granted.
    """
    bench = Bench(cfg)
    small = [(0, core) for core in range(1, 8)]
    last = {}
    for when in range(cycles):
        for kind, core in small:
            granted = last.get((kind, core), -9)
            if not bench.req[kind][core] and bench.cycle >= granted + 2:
                bench.raise_request(kind, core, to_level=0, full=1)
        if when == 60:
            start = bench.cycle
            bench.raise_request(1, 0, to_level=1, full=1)
        count = len(bench.grants)
        bench.step()
        for t, kind, core in bench.grants[count:]:
            last[(kind, core)] = t
    waits = [t - start for t, k, c in bench.grants if (k, c) == (1, 0)]
    return waits[0] if waits else None


def test_starvation():
    """Small requests raised again cannot hold back an aged large one."""
    check("reset bound for every request",
          request_bound(RampConfig()) == 211,
          f"({request_bound(RampConfig())})")
    unaged = RampConfig(age=0xFFFF, **STARVE_CFG)
    waited = starve(unaged, 4000)
    check("without ageing the large wake starves", waited is None,
          f"(granted after {waited} cycles)")
    cfg = RampConfig(age=128, **STARVE_CFG)
    bound = request_bound(cfg)
    waited = starve(cfg, 4000)
    check("aged large wake within W", waited is not None and waited <= bound,
          f"(granted after {waited} of {bound} cycles)")


def test_age_order():
    """An aged request holds back a later one that fits."""
    cfg = RampConfig(max=15, size=1000, rate=10, time=0, age=20,
                     steps=[0, 100, 900] + [0] * 13)
    bench = Bench(cfg)
    bench.raise_request(0, 0, to_level=2, full=1)
    bench.step(8)
    start = bench.cycle
    bench.raise_request(0, 1, to_level=2, full=1)
    bench.step(25)
    bench.raise_request(0, 2, to_level=1, full=1)
    bench.step(250)
    order = [(t - start, c) for t, _, c in bench.grants]
    # Core 2 fits from its raise but waits behind aged core 1, then ages
    # itself and waits for the bucket to refill the 900 that core 1 took.
    check("aged request first, on a full bucket",
          [c for _, c in order] == [0, 1, 2]
          and order[2][0] - order[1][0] >= 90,
          f"({order})")


def main():
    test_single()
    test_round_robin()
    test_bucket()
    test_slots()
    test_reset()
    test_bound()
    test_starvation()
    test_age_order()
    print(f"test_ramp_model: {len(failures)} failures")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
