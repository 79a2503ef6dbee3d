#!/usr/bin/env python3
"""Spending of the grant under capped cores."""

import argparse
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from dv.model import msk_control_model as cm  # noqa: E402
import check_control as cc  # noqa: E402

WATT = 65536.0

# Allocations that must be judged in each log, with the cap in force and after it
MIN_CAPPED = 5
MIN_LIFTED = 1

# Allocations after the cap is lifted that count as the lift
LIFT_SPAN = 4


class Recorder:
    """Keeps the inputs and the result of every model allocation, and the
    inputs of the demand pass behind every bank."""

    def __init__(self):
        self.records = []
        self.allocate = cm.allocate
        self.demand_pass = cm.demand_pass
        self.demand_scan = cm.demand_scan
        self.passes = {}
        self.banks = {}

    def install(self):
        """Route the model's allocation and demand pass through this."""
        cm.allocate = self
        cm.demand_pass = self.record_pass
        cm.demand_scan = self.record_scan

    def record_pass(self, *args):
        """Run the demand pass and keep its inputs."""
        entries = self.demand_pass(*args)
        self.passes[id(entries)] = (entries, args)
        return entries

    def record_scan(self, entries):
        """Run the scan and tie the bank to its demand pass."""
        bank = self.demand_scan(entries)
        kept = self.passes.get(id(entries))
        if kept is not None and kept[0] is entries:
            self.banks[id(bank)] = (bank, kept[1])
        return bank

    def __call__(self, cfg, activity, temp, caps, opstate, grant, rail_budget,
                 thermal_budget, rot=0, **options):
        result = self.allocate(cfg, activity, temp, caps, opstate, grant,
                               rail_budget, thermal_budget, rot, **options)
        bank = options.get("bank")
        kept = self.banks.get(id(bank)) if bank is not None else None
        if options.get("committed", True) and kept and kept[0] is bank:
            self.records.append({
                "args": (cfg, activity, temp, caps, opstate, grant,
                         rail_budget, thermal_budget, rot),
                "options": options, "result": result, "pass": kept[1]})
        return result


def review_allocation(recorder, record):
    """The same allocation under the rule of review cases RD-1 and RD-2.

    The bank is rebuilt from the inputs of its own demand pass with every
    demand priced at the capped ceiling, and a core whose ceiling rose since
    that pass is priced at its new ceiling, so that it takes the water level.
    """
    cfg, activity, temp, limits, opstate, power, previous, classes = \
        record["pass"]
    alloc_cfg, _, _, caps, alloc_state = record["args"][:5]
    now = cm.core_limits(alloc_cfg, caps, alloc_state, len(activity))
    soft = [max(limits.ceiling[c], now.ceiling[c]) if limits.active[c]
            else limits.floor[c] for c in range(len(activity))]
    capped = cm.CoreLimits(soft, limits.floor, limits.rail_floor,
                           limits.active)
    entries = recorder.demand_pass(cfg, activity, temp, capped, opstate,
                                   power, previous, classes)
    options = dict(record["options"])
    options["bank"] = recorder.demand_scan(entries)
    return recorder.allocate(*record["args"], **options)


# One more raise is bounded by the core's next level at the top voltage plus
# a one-level lift of its rail, with one code of rounding per price
def one_raise(record):
    """Largest charge of one more raise, or None when no core can rise."""
    cfg, activity, temp, caps, opstate, _, _, thermal, _ = record["args"]
    level = record["result"]["level"]
    num_cores = len(activity)
    limits = cm.core_limits(cfg, caps, opstate, num_cores)
    pricer = cm.Pricer(cfg)
    top = cm.TOP_LEVEL

    def price(core, lvl, rail_level):
        return pricer.price(activity[core], temp[core], lvl, rail_level)

    # Charge a one-level lift of each rail
    lift = []
    for r, cores in enumerate(cm.rail_members(num_cores)):
        rail_level = max([limits.rail_floor[r]] + [level[c] for c in cores])
        above = min(rail_level + 1, top)
        lift.append(sum(price(c, level[c], above)
                        - price(c, level[c], rail_level) + 1 for c in cores))

    # Add the next level of every core that can still rise
    largest = None
    for c in range(num_cores):
        if level[c] >= limits.ceiling[c]:
            continue
        if price(c, level[c] + 1, top) > thermal[c]:
            continue
        charge = (price(c, level[c] + 1, top) - price(c, level[c], top) + 1
                  + lift[c // cm.CORES_PER_RAIL])
        largest = charge if largest is None else max(largest, charge)
    return largest, limits


def judge(path, recorder):
    """Judge every recorded allocation of one log; return the faults."""
    faults = []
    phases = {"uncapped": [], "capped": [], "lifted": []}
    records = recorder.records

    # Judge the allocations under the grant that the test holds at its maximum
    grants = [record["args"][5] for record in records]
    held = max(set(grants), key=grants.count) if grants else None
    print(f"check_pricing: {path.name}: {grants.count(held)} of "
          f"{len(grants)} allocations under the held grant "
          f"{(held or 0) / WATT:.3f} W")
    since_cap = None
    recent = []
    for number, record in enumerate(records):
        cfg, activity = record["args"][0], record["args"][1]
        grant = record["args"][5]
        allowed, limits = one_raise(record)
        capped = [c for c in range(len(activity))
                  if limits.ceiling[c] < cfg.sw_ceiling[c]]
        lowered = any(now < before for ceiling in recent
                      for now, before in zip(limits.ceiling, ceiling))
        recent = (recent + [limits.ceiling])[-2:]
        if capped:
            phase = "capped"
            since_cap = 0
        elif since_cap is not None and since_cap < LIFT_SPAN:
            phase = "lifted"
            since_cap += 1
        else:
            phase = "uncapped"
        if grant != held:
            continue

        # Skip the allocations whose demand pass ran before a cap fell,
        # because the demand pass works on the limits of the allocation before
        if lowered:
            print(f"check_pricing: {path.name}: allocation {number} follows "
                  f"a lowered ceiling, not judged")
            continue
        spent = sum(record["result"]["price"])
        review = sum(review_allocation(recorder, record)["price"])
        if allowed is None:
            print(f"check_pricing: {path.name}: allocation {number} "
                  f"({phase}) saturated, {spent / WATT:.3f} W of "
                  f"{grant / WATT:.3f} W")
            continue
        phases[phase].append((spent, review, grant, allowed))
        if spent + allowed < min(review, grant):
            faults.append(f"{path.name}: allocation {number} ({phase}, cores "
                          f"{capped} capped): {spent / WATT:.3f} W of "
                          f"{grant / WATT:.3f} W, {review / WATT:.3f} W with "
                          f"the demand at the capped ceiling, one raise "
                          f"{allowed / WATT:.3f} W")

    # Report the least spent in every phase
    for phase, rows in phases.items():
        if not rows:
            print(f"check_pricing: {path.name}: no {phase} allocation judged")
            continue
        spent, review, grant, allowed = min(rows, key=lambda row: row[0])
        print(f"check_pricing: {path.name}: {len(rows)} {phase} allocations, "
              f"least spent {spent / WATT:.3f} W of {grant / WATT:.3f} W "
              f"({review / WATT:.3f} W with the demand at the capped "
              f"ceiling, one raise {allowed / WATT:.3f} W)")
    if len(phases["capped"]) < MIN_CAPPED:
        faults.append(f"{path.name}: only {len(phases['capped'])} capped "
                      f"allocations judged, {MIN_CAPPED} needed")
    if len(phases["lifted"]) < MIN_LIFTED:
        faults.append(f"{path.name}: no allocation judged after the cap was "
                      f"lifted")
    return faults


def main():
    """Check the logs of the named tests."""
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="+", help="test names, as logged")
    args = parser.parse_args()
    build_dir = os.environ.get("MSK_BUILD_DIR")
    if not build_dir:
        print("check_pricing: MSK_BUILD_DIR is not set")
        return 1
    recorder = Recorder()
    recorder.install()
    failed = False
    for test in args.tests:
        paths = sorted((Path(build_dir) / "top").glob(f"{test}_*.log"))
        if not paths:
            print(f"check_pricing: FAIL no log of test {test}")
            failed = True
            continue
        for path in paths:
            print(f"check_pricing: checking {path.name}", flush=True)
            recorder.records = []
            stats, _, faults = cc.check_log(path)
            print(f"check_pricing: {path.name}: {stats.get('alloc', 0)} "
                  f"allocations compared with the reads, "
                  f"{len(recorder.records)} modelled, {len(faults)} "
                  f"control-path faults", flush=True)
            if stats.get("alloc", 0) < 10:
                faults.append(f"{path.name}: fewer than 10 allocations "
                              "compared with the reads")
            faults += judge(path, recorder)
            for text in faults[:20]:
                print(f"check_pricing: FAIL {text}")
            if faults:
                failed = True
    print("check_pricing: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
