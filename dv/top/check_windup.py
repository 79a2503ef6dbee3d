#!/usr/bin/env python3
"""Capping results of the windup tests against the loop model."""

import argparse
import copy
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from dv.model import msk_control_model as cm  # noqa: E402
import check_control as cc  # noqa: E402

# Periods of a cap step run on the loop model, and the loop delays it covers
STEP_PERIODS = 20
DELAYS = (1, 2, 3)

# Share of the cap that a settled allocation may price below its grant,
# from the allocator chapter, and the price of one rail lift with the
# testbench's op-point table, from the capping chapter
PRICE_SHORT_PERCENT = 2
RAIL_LIFT = 1 << 16

MIN_PERIODS = 10


def enables(path, start):
    """First period start of every enable logged after a cycle."""
    firsts = set()
    with open(path, encoding="ascii") as source:
        for line in source:
            words = line.split()
            if words and words[0] == "enable" and int(words[1]) >= start:
                firsts.add(int(words[3]))
    return firsts


def loop_config(regs, cycle, num_rails):
    """Capping configuration from the register images in a cycle."""
    gains = [regs.at(addr, cycle) for addr in
             (cc.CAP_PKG_GAIN, cc.CAP_RAIL_GAIN, cc.CAP_THERM_GAIN)]
    return cm.CappingConfig(
        pkg_limit=regs.at(cc.CAP_PKG_LIMIT, cycle) & 0x3FFFFFFF,
        rail_limit=[regs.at(cc.CAP_RAIL_LIMIT + 4 * r, cycle) & 0x7FFFFFF
                    for r in range(num_rails)],
        therm_limit=regs.at(cc.CAP_THERM_LIMIT, cycle) & 0x3FF,
        kp_pkg=gains[0] & 0xFFFF, ki_pkg=gains[0] >> 16,
        kp_rail=gains[1] & 0xFFFF, ki_rail=gains[1] >> 16,
        kp_therm=gains[2] & 0xFFFF, ki_therm=gains[2] >> 16,
        pkg_max=regs.at(cc.CAP_PKG_MAX, cycle) & 0x3FFFFFFF,
        rail_max=regs.at(cc.CAP_RAIL_MAX, cycle) & 0x3FFFFFFF,
        core_max=regs.at(cc.CAP_CORE_MAX, cycle) & 0xFFFFFF)


def step_low(package, measured, ceiling, cfg):
    """Lowest power of the package loop model after a limit step, over the
    loop delays, from the model's integrator and the last measurement. The
    allocation spends the grant up to ``ceiling``, the power of every core
    at its ceiling, and is saturated from there on."""
    lowest = None
    for delay in DELAYS:
        scope = copy.deepcopy(package)
        power = [measured] * delay
        saturated = measured >= ceiling
        for n in range(STEP_PERIODS):
            grant = cm.pi_step(scope, cfg.pkg_limit - power[n], cfg.kp_pkg,
                               cfg.ki_pkg, cfg.pkg_max, cm.SCOPE_PACKAGE,
                               saturated, False, ceiling)
            saturated = grant >= ceiling
            power.append(min(grant, ceiling))
        low = min(power)
        lowest = low if lowest is None else min(lowest, low)
    return lowest


def check_log(path):
    """Run the loop model on one log; return the faults found."""
    faults = []
    log = cc.Log(path)
    seg = log.segments[-1]
    regs = cc.Registers(seg.writes)
    firsts = enables(path, seg.start)
    loop = cm.CappingLoop(log.num_cores, log.num_rails)
    starts = sorted(seg.latches)
    valids = sorted(seg.results)
    states = []
    compared = 0
    for index, start in enumerate(starts):
        end = starts[index + 1] if index + 1 < len(starts) else None
        valid = next((v for v in valids if v > start and
                      (end is None or v < end)), None)
        if valid is None:
            if end is not None:
                faults.append(f"period at {start}: no capping result logged")
            continue
        used = seg.used.get(valid)
        flags = seg.flags.get(start)
        temps = seg.temps.get(start)
        if used is None or flags is None or temps is None:
            faults.append(f"period at {start}: inputs not logged")
            continue
        if start in firsts:
            loop.started = False
        cfg = loop_config(regs, start, log.num_rails)
        policy = regs.at(cc.CTRL, start) >> 4 & 0x7
        if policy == cm.POLICY_HYBRID:
            faults.append(f"period at {start}: hybrid policy not modelled")
            break
        pkg_power, rail_current = seg.latches[start][:2]
        expected = loop.period(cfg, pkg_power, rail_current, temps, flags,
                               used[0], used[1], policy)
        seen = seg.results[valid]
        names = ["grant"] + [f"rail {r}" for r in range(log.num_rails)] + \
            [f"core {c}" for c in range(log.num_cores)]
        wanted = [expected[0]] + expected[1] + expected[2]
        got = [seen[0]] + seen[1] + seen[2]
        wrong = [(n, g, w) for n, g, w in zip(names, got, wanted) if g != w]
        for name, value, model in wrong[:3]:
            faults.append(f"period at {start}: {name} {value}, model {model}")
        compared += 1
        print(f"check_windup: period at {start}: measured "
              f"{pkg_power / 65536:.2f} W, grant {seen[0] / 65536:.2f} W, "
              f"model {expected[0] / 65536:.2f} W, {len(wrong)} of "
              f"{len(got)} results differ", flush=True)
        states.append((start, copy.deepcopy(loop.package), pkg_power))

    if compared < MIN_PERIODS:
        faults.append(f"only {compared} periods compared")

    # Package limit writes after the enable: power against the model's step
    limits = [w for w in seg.writes if w[1] == cc.CAP_PKG_LIMIT and
              firsts and w[0] > min(firsts)]
    for cycle, _, data, _ in limits:
        before = [s for s in states if s[0] <= cycle]
        if not before:
            faults.append(f"limit write at {cycle}: no period before it")
            continue
        # Start from the uncapped power as measured, where the loop that
        # the chapter gives holds a saturated integrator at the priced sum
        package = before[-1][1]
        ceiling = max(s[2] for s in before[-4:])
        package = copy.deepcopy(package)
        package.integrator = min(package.integrator, ceiling)
        cfg = loop_config(regs, cycle + 1, log.num_rails)
        floor = step_low(package, ceiling, ceiling, cfg) \
            - cfg.pkg_limit * PRICE_SHORT_PERCENT // 100 - RAIL_LIFT
        after = [seg.latches[s][0] for s in starts if s > cycle][:STEP_PERIODS]
        if len(after) < STEP_PERIODS:
            faults.append(f"limit write at {cycle}: only {len(after)} "
                          "periods after it")
        low = min(after) if after else 0
        print(f"check_windup: limit {cfg.pkg_limit / 65536:.2f} W at cycle "
              f"{cycle}: model low {floor / 65536:.2f} W with "
              f"{PRICE_SHORT_PERCENT} % of the cap and 1 W, measured low "
              f"{low / 65536:.2f} W ({100 * low / cfg.pkg_limit:.1f} % of "
              "the cap)", flush=True)
        if low < floor:
            faults.append(f"limit write at {cycle}: package power "
                          f"{low / 65536:.2f} W below the model's "
                          f"{floor / 65536:.2f} W")
    print(f"check_windup: {path.name}: {compared} periods compared",
          flush=True)
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="+", help="test names, as logged")
    options = parser.parse_args()
    build_dir = os.environ.get("MSK_BUILD_DIR")
    if not build_dir:
        print("check_windup: MSK_BUILD_DIR is not set")
        print("TEST FAILED")
        return 1
    failed = False
    for test in options.tests:
        paths = sorted((Path(build_dir) / "top").glob(f"{test}_*.log"))
        if not paths:
            print(f"check_windup: FAIL no log of {test}")
            failed = True
        for path in paths:
            print(f"check_windup: checking {path.name}", flush=True)
            faults = check_log(path)
            for fault in faults[:20]:
                print(f"check_windup: FAIL {path.name}: {fault}")
            failed |= bool(faults)
    print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
