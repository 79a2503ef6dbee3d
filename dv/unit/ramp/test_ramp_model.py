#!/usr/bin/env python3
"""Ramp limiter model checks"""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.unit.ramp.ramp_model import (  # noqa: E402
    RESET_HOLD, RESET_SIZE, RESET_STEP, SLOTS, RampConfig, RampInputs,
    RampModel, latency_bound, request_bound)

CORES = 16
RAILS = 2
failures = []


def fast(**fields):
    """Eight slots, no hold, the largest refill and zero steps."""
    values = dict(max=8, size=RESET_SIZE, rate=0xFFFFFF, time=0, age=128,
                  steps=[0] * 16)
    values.update(fields)
    return RampConfig(**values)


def check(name, condition, detail=""):
    """Record and print one check."""
    print(f"test_ramp_model: {name}: {'ok' if condition else 'FAILED'} "
          f"{detail}")
    if not condition:
        failures.append(name)


class Bench:
    """Requesters that follow the handshake around the model."""

    def __init__(self, cfg=None, warm=0):
        self.model = RampModel(CORES, RAILS)
        self.cfg = cfg or fast()
        self.warm = warm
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

    def withdraw(self, kind, core):
        self.req[kind][core] = 0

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
                full=[list(r) for r in self.full], cfg=self.cfg,
                warm_rst=self.warm)
            out = self.model.cycle(inputs)
            self.outputs.append(out)
            for kind in range(3):
                for core in range(CORES):
                    if out.grant[kind][core]:
                        self.grants.append((self.cycle, kind, core))
                        self.req[kind][core] = 0
            self.cycle += 1


def test_single():
    """A lone request is granted four cycles after it is raised."""
    bench = Bench()
    start = bench.cycle
    bench.raise_request(1, 3)
    bench.step(12)
    check("shortest latency", bench.grants == [(start + 4, 1, 3)],
          f"({bench.grants})")
    hold = [out.hold[3] for out in bench.outputs[start:start + 6]]
    check("hold until the grant cycle", hold == [1, 1, 1, 1, 0, 0],
          f"({hold})")
    waiting = [out.waiting[0] for out in bench.outputs[start:start + 7]]
    check("waiting one cycle late", waiting == [0, 1, 1, 1, 1, 0, 0],
          f"({waiting})")
    longest = [out.longest[0] for out in bench.outputs[start + 4:start + 8]]
    check("longest wait two cycles after the grant", longest == [0, 0, 4, 4],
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
          order == [(4, 0, 2), (4, 1, 9), (7, 0, 7), (10, 2, 1)],
          f"({order})")

    # The pointer sits after the last grant, so a lower index waits its turn
    bench.raise_request(0, 0)
    bench.raise_request(2, 4)
    start = bench.cycle
    bench.step(12)
    order = [(t - start, k, c) for t, k, c in bench.grants[4:]]
    check("pointer after the last grant", order == [(4, 2, 4), (7, 0, 0)],
          f"({order})")


def test_bucket():
    """Charge, refill and a step larger than the bucket."""
    cfg = RampConfig(max=15, size=1000, rate=10, time=0,
                     steps=[0, 300, 600, 2000] + [0] * 12)
    bench = Bench(cfg)
    bench.step(3)
    tokens = [out.tokens[0] for out in bench.outputs[1:4]]
    check("reset empties the bucket, which refills by RATE",
          tokens == [0, 10, 20], f"({tokens})")
    bench.step(100)
    tokens = [out.tokens[0] for out in bench.outputs[-2:]]
    check("refill saturates at the size", tokens == [1000, 1000],
          f"({tokens})")

    start = bench.cycle
    bench.raise_request(0, 0, to_level=2, from_level=0)
    bench.raise_request(0, 1, to_level=2, from_level=1)
    bench.step(12)
    order = [(t - start, c) for t, _, c in bench.grants]
    tokens = [out.tokens[0] for out in bench.outputs[start:start + 12]]
    check("two grants", order == [(4, 0), (7, 1)], f"({order})")
    check("charged at the end of the grant cycle",
          tokens[4] == 1000 and tokens[5] == 410 and tokens[8] == 140,
          f"({tokens})")

    # Full step of level 3 exceeds the size: waits for a full bucket
    bench.step(100)
    start = bench.cycle
    bench.raise_request(2, 2, to_level=3, full=1)
    bench.step(6)
    granted = [t for t, k, c in bench.grants if (k, c) == (2, 2)]
    check("large step granted when full", granted == [start + 4],
          f"({granted})")
    tokens = [out.tokens[0] for out in bench.outputs[start + 5:start + 6]]
    check("large step empties the bucket", tokens == [10], f"({tokens})")

    # A step of 300 then waits for the refill
    start = bench.cycle
    bench.raise_request(2, 3, to_level=1, full=1)
    bench.step(40)
    granted = [t - start for t, k, c in bench.grants if (k, c) == (2, 3)]
    check("waits for enough tokens", granted == [30], f"({granted})")


def test_slots():
    """A slot is held for TIME cycles after the grant."""
    cfg = fast(max=1, time=10)
    bench = Bench(cfg)
    start = bench.cycle
    bench.raise_request(0, 0)
    bench.raise_request(0, 1)
    bench.step(30)
    order = [t - start for t, _, _ in bench.grants]
    active = [out.active[0] for out in bench.outputs[start + 4:start + 17]]
    check("second grant after the slot frees", order == [4, 17],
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
    check("granted four cycles after reset", bench.grants == [(start + 4, 1,
                                                               12)],
          f"({bench.grants})")
    longest = bench.outputs[start + 6].longest[1]
    check("wait counted from the first cycle after reset", longest == 4,
          f"({longest})")


def test_reset_values():
    """Reset values, empty buckets and busy slots after a reset alone."""
    reset = RampConfig()
    check("reset values", (reset.max, reset.size, reset.rate, reset.time,
                           reset.age)
          == (1, RESET_SIZE, 1, RESET_HOLD, 128),
          f"({reset})")
    rising = [0x0FFFFF, 0x1FFFFF, 0x2FFFFF, 0x3FFFFF, 0x4FFFFF, 0x5FFFFF,
              0x6FFFFF, 0x7FFFFF, 0x8FFFFF, 0x9FFFFF, 0xAFFFFF, 0xBFFFFF,
              0xCFFFFF, 0xDFFFFF, 0xEFFFFF, 0xFFFFFF]
    check("reset step table rising to the largest step",
          reset.steps == rising and max(reset.steps) == RESET_STEP,
          f"({[hex(step) for step in reset.steps]})")
    check("W at the reset values", request_bound(reset) == 520_093_850,
          f"({request_bound(reset)})")
    check("B at the reset values", latency_bound(reset) == 402_653_208,
          f"({latency_bound(reset)})")

    # Reset values: the first grant waits for one largest step of refill
    bench = Bench(RampConfig())
    bench.raise_request(0, 5, to_level=3, full=1)
    bench.step(40)
    tokens = [out.tokens[0] for out in bench.outputs[1:5]]
    check("empty bucket refilled by one a cycle", tokens == [0, 1, 2, 3],
          f"({tokens})")
    check("no grant on an empty bucket", bench.grants == [],
          f"({bench.grants})")

    # A frequency increase of one level is charged 0x100000 by the reset table,
    # so at a refill of 0x1000 and with no ageing its decision waits 256 cycles
    bench = Bench(RampConfig(rate=0x1000, age=0xFFFF))
    bench.raise_request(0, 2, from_level=3, to_level=4)
    bench.step(300)
    check("one-level increase waits for its step at the reset table",
          bench.grants == [(1 + 256 + 2, 0, 2)], f"({bench.grants})")

    # A reset with warm_rst high holds every slot for the longest hold
    bench = Bench(fast(), warm=1)
    end = bench.cycle - 1
    bench.raise_request(0, 1)
    bench.raise_request(1, 1)
    bench.step(RESET_HOLD + 12)
    active = [bench.outputs[t].active[0]
              for t in (end + 1, end + RESET_HOLD, end + RESET_HOLD + 1)]
    check("every slot busy after a reset alone", active == [SLOTS, SLOTS, 0],
          f"({active})")
    order = [(t - end, k, c) for t, k, c in bench.grants]
    check("first grants once the slots free",
          order == [(RESET_HOLD + 3, 0, 1), (RESET_HOLD + 6, 1, 1)],
          f"({order})")

    # A power-on reset frees every slot, even after a reset alone
    bench = Bench(fast(), warm=1)
    bench.warm = 0
    bench.rst_n = 0
    bench.step(2)
    bench.rst_n = 1
    start = bench.cycle
    bench.raise_request(0, 1)
    bench.step(8)
    check("power-on reset frees the slots",
          bench.outputs[start].active[0] == 0
          and bench.grants == [(start + 4, 0, 1)], f"({bench.grants})")


def test_withdraw():
    """A request dropped before its grant gets no grant, charge or slot."""
    cfg = fast(max=1, time=30, size=1000, rate=1,
               steps=[0, 400] + [0] * 14)
    for drop in range(1, 6):
        bench = Bench(cfg)
        bench.step(1100)
        start = bench.cycle
        bench.raise_request(0, 5, to_level=1, full=1)
        bench.step(drop)
        bench.withdraw(0, 5)
        bench.step(8)
        granted = drop > 4
        tokens = bench.outputs[-1].tokens[0]
        active = bench.outputs[-1].active[0]
        check(f"withdrawn {drop} cycles after the raise",
              (bench.grants == [(start + 4, 0, 5)]) == granted
              and (tokens < 1000) == granted and (active == 1) == granted,
              f"(grants {bench.grants}, tokens {tokens}, slots {active})")
        if granted:
            continue

        # The pointer did not move: requester 3 still goes before 7
        bench.raise_request(0, 7)
        bench.raise_request(0, 3)
        start = bench.cycle
        bench.step(40)
        order = [(t - start, c) for t, _, c in bench.grants]
        check(f"pointer kept after a withdrawal {drop} cycles after the raise",
              [c for _, c in order] == [3, 7] and order[0][0] == 4,
              f"({order})")

    # A withdrawn winner leaves the next decision to go on
    bench = Bench(fast())
    start = bench.cycle
    bench.raise_request(0, 2)
    bench.step(2)
    bench.raise_request(0, 4)
    bench.step(2)
    bench.withdraw(0, 2)
    bench.step(10)
    order = [(t - start, c) for t, _, c in bench.grants]
    check("decision after a withdrawn winner goes on", order == [(6, 4)],
          f"({order}, withdrawn {bench.model.withdrawn})")

    # Raised again two cycles after the withdrawal, decided with its own step
    bench = Bench(cfg)
    bench.step(1100)
    start = bench.cycle
    bench.raise_request(0, 5, to_level=1, full=1)
    bench.step(3)
    bench.withdraw(0, 5)
    bench.step(2)
    bench.raise_request(0, 5, to_level=0, full=1)
    bench.step(8)
    tokens = bench.outputs[-1].tokens[0]
    check("raised again after a withdrawal",
          bench.grants == [(start + 9, 0, 5)] and tokens == 1000,
          f"(grants {bench.grants}, tokens {tokens})")


def test_bound():
    """The burst bound with eight slots, no hold and zero steps is 73 cycles."""
    check("burst bound", latency_bound(fast()) == 73,
          f"({latency_bound(fast())})")
    bench = Bench()
    start = bench.cycle
    for kind in range(3):
        for core in range(8):
            bench.raise_request(kind, core)
    bench.step(100)
    last = max(t for t, _, _ in bench.grants) - start
    check("burst within the bound", len(bench.grants) == 24 and last <= 73,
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
    check("bound for every request", request_bound(fast()) == 210,
          f"({request_bound(fast())})")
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
    bench.step(110)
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
    test_reset_values()
    test_withdraw()
    test_bound()
    test_starvation()
    test_age_order()
    print(f"test_ramp_model: {len(failures)} failures")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
