#!/usr/bin/env python3
"""Hybrid set-point trim cases of the capping loop"""

import os
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.model.msk_control_model import (  # noqa: E402
    POLICY_EQUAL, POLICY_HYBRID, CappingConfig, CappingLoop, hybrid_trim)

BUILDS = {"large": {"cores": 64, "rails": 8}, "small": {"cores": 16, "rails": 2}}
PERIOD_CYCLES = 450
WATT = 1 << 16
BUDGET_TOP = (1 << 30) - 1
GAIN_TOP = (1 << 16) - 1
GUARD_TOP = (1 << 15) - 1
GUARD_BOTTOM = -(1 << 15)
MARGIN_MIN = -(1 << 16)
MARGIN_MAX = (1 << 16) - 1
RANDOM_PERIODS = 40


@dataclass
class Period:
    """Settings latched at one start and the margins driven in its cycles."""

    policy: int = POLICY_HYBRID
    gain: int = 4
    guard: int = 400
    limit: int = 100 * WATT
    power: int = 90 * WATT
    kp: int = 128
    ki: int = 64
    top: int = 200 * WATT
    # Cycles with the loop disabled before this period's start, 0 to run on
    gap: int = 0
    # (rail, cycle offset from the start, margin)
    events: list = field(default_factory=list)


def level(rails, value, offset=0):
    """Events that set every rail to one margin."""
    return [(rail, offset, value) for rail in range(rails)]


def directed(rails):
    """Periods with a known smallest margin before each trimmed start."""
    periods = []

    # Restart, then a window whose only dip is in its last cycle
    periods.append(Period(gap=5, events=level(rails, 2000)))
    periods.append(Period(events=level(rails, 2000) + [(rails - 1, 449, 150)]))

    # A dip in the start cycle counts for the period that starts there
    periods.append(Period(events=level(rails, MARGIN_MIN)))
    periods.append(Period(events=level(rails, 900)))

    # Margin exactly at the guard, then one code below it
    periods.append(Period(guard=900, events=level(rails, 899)))
    periods.append(Period(guard=900, events=level(rails, 1000)))

    # Negative guard: margin exactly at it, then one code below it
    periods.append(Period(guard=-400, events=level(rails, -401)))
    periods.append(Period(guard=-400, events=level(rails, -400)))
    periods.append(Period(guard=-400, events=level(rails, 300)))

    # Lowest guard against the deepest margin
    periods.append(Period(guard=GUARD_BOTTOM, events=level(rails, MARGIN_MIN)))
    periods.append(Period(guard=GUARD_BOTTOM, events=level(rails, 0)))

    # Deepest margin, largest gain and guard: the trim clamps to the limit
    periods.append(Period(events=level(rails, MARGIN_MIN, 17)))
    periods.append(Period(gain=GAIN_TOP, guard=GUARD_TOP, limit=BUDGET_TOP,
                          events=level(rails, MARGIN_MAX)))

    # Trim at and around the limit: shortfall 100 below a guard of 600
    shortfall, gain = 100, 3
    exact = (gain * shortfall) << 8
    dip = level(rails, 2000) + [(0, 200, 500)]
    periods.append(Period(events=dip))
    for limit in (exact, exact - 1, exact + 255, exact + 256):
        periods.append(Period(gain=gain, guard=600, limit=limit,
                              power=limit // 2, events=dip))

    # Other policies keep the limit whatever the margins
    for policy in range(POLICY_EQUAL, POLICY_HYBRID):
        periods.append(Period(policy=policy, gain=GAIN_TOP, guard=GUARD_TOP,
                              events=level(rails, -3000)))

    # First period after a restart under the hybrid policy
    periods.append(Period(gap=17, events=level(rails, MARGIN_MIN)))
    periods.append(Period(events=level(rails, 5000)))
    return periods


def pick_margin(rng, guard):
    kind = rng.randrange(6)
    if kind == 0:
        return rng.choice([MARGIN_MIN, MARGIN_MAX, 0, -1])
    if kind <= 3:
        return max(MARGIN_MIN, min(MARGIN_MAX, guard + rng.randint(-300, 300)))
    return rng.randint(MARGIN_MIN, MARGIN_MAX)


def random_period(rng, rails):
    period = Period()
    period.policy = POLICY_HYBRID if rng.randrange(4) else rng.randrange(8)
    if period.policy > POLICY_HYBRID:
        period.policy = POLICY_HYBRID
    period.gain = rng.choice([0, 1, GAIN_TOP, rng.randint(1, 64),
                              rng.randint(1, 64), rng.randint(0, GAIN_TOP)])
    period.guard = rng.choice([0, GUARD_TOP, GUARD_BOTTOM,
                               rng.randint(-4000, 4000),
                               rng.randint(GUARD_BOTTOM, GUARD_TOP)])
    period.limit = rng.choice([0, BUDGET_TOP, rng.randint(0, 1 << 20),
                               rng.randint(20 * WATT, 300 * WATT)])
    period.power = rng.randint(0, 300 * WATT)
    period.kp = rng.choice([0, 128, rng.randint(0, 1024)])
    period.ki = rng.choice([0, 64, rng.randint(0, 512)])
    period.top = rng.choice([BUDGET_TOP, rng.randint(0, 400 * WATT)])
    period.gap = rng.randint(1, 40) if rng.randrange(12) == 0 else 0
    for rail in range(rails):
        for _ in range(rng.randrange(5)):
            offset = rng.choice([0, PERIOD_CYCLES - 1,
                                 rng.randrange(PERIOD_CYCLES)])
            period.events.append((rail, offset, pick_margin(rng, period.guard)))
    return period


def expect(periods, cores, rails):
    """Run the model over the periods: (trim, grant) of each."""
    results = []
    held = [0] * rails
    seen = None
    loop = None
    for period in periods:
        if period.gap or loop is None:
            loop = CappingLoop(num_cores=cores, num_rails=rails)
            seen = None
        cfg = CappingConfig(pkg_limit=period.limit, rail_limit=[0] * rails,
                            therm_limit=0, kp_pkg=period.kp, ki_pkg=period.ki,
                            pkg_max=period.top, hybrid_gain=period.gain,
                            hybrid_guard=period.guard)
        grant, _, _ = loop.period(cfg, period.power, [0] * rails,
                                  [0] * cores, policy=period.policy,
                                  margins=seen)
        if period.policy == POLICY_HYBRID and seen is not None:
            if loop.trim != hybrid_trim(period.limit, period.gain, seen,
                                        period.guard):
                raise SystemExit("model trim differs from hybrid_trim")
        results.append((loop.trim, grant))

        # Margins of every cycle of this period, for the next start. Of two
        # events of a rail in one cycle only the later one is seen.
        seen = []
        for rail in range(rails):
            timeline = {}
            for r, offset, value in period.events:
                if r == rail:
                    timeline[offset] = value
            if 0 not in timeline:
                seen.append(held[rail])
            seen += list(timeline.values())
            if timeline:
                held[rail] = timeline[max(timeline)]
    return results


def write_cases(path, periods, results):
    lines = [str(len(periods))]
    for period, (trim, grant) in zip(periods, results):
        lines.append(" ".join(str(value) for value in (
            period.policy, period.gain, period.guard, period.limit,
            period.power, period.kp, period.ki, period.top, period.gap,
            trim, grant, len(period.events))))
        for rail, offset, value in sorted(period.events, key=lambda e: e[1]):
            lines.append(f"{rail} {offset} {value}")
    path.write_text("\n".join(lines) + "\n")


def main():
    build_dir = os.environ.get("MSK_BUILD_DIR")
    if not build_dir:
        print("TEST FAILED: MSK_BUILD_DIR is not set")
        return 1
    out_dir = Path(build_dir) / "cap"
    out_dir.mkdir(parents=True, exist_ok=True)
    for name, build in BUILDS.items():
        rng = random.Random(f"hybrid {name}")
        rails = build["rails"]
        periods = directed(rails)
        periods += [random_period(rng, rails) for _ in range(RANDOM_PERIODS)]
        results = expect(periods, build["cores"], rails)
        trimmed = sum(1 for trim, _ in results if trim)
        clamped = sum(1 for period, (trim, _) in zip(periods, results)
                      if trim and trim == period.limit)
        path = out_dir / f"hybrid_{name}.txt"
        write_cases(path, periods, results)
        print(f"{name}: {len(periods)} periods, {trimmed} with a trim, "
              f"{clamped} of them clamped to the limit, written to {path}")
        negative = sum(1 for period, (trim, _) in zip(periods, results)
                       if trim and period.guard < 0)
        print(f"{name}: {negative} trimmed periods with a negative guard")
        if trimmed - clamped < 8 or clamped < 3 or negative < 3:
            print(f"TEST FAILED: too few trimmed, clamped or negative-guard "
                  f"periods in {name}")
            return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
