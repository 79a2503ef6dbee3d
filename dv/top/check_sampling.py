#!/usr/bin/env python3
"""Offline check of the committed levels that the predictor prices."""

import argparse
import bisect
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

import check_control as cc  # noqa: E402
from dv.model import msk_control_model as cm  # noqa: E402

# A THERM_HOT write that completes in cycle t acts from t + 1, moves the cap
# in t + 2, and the sequencer shows it in the committed levels from t + 5
HOT_TO_COMMIT = 5
LIMIT_TO_COMMIT = 3
OFFSETS = range(-3, 4)
REQUEST_SPAN = 100


class LevelChecker(cc.Checker):
    """Control-path model with the committed levels taken from the bus."""

    power = False

    def pinned_levels(self, cycle):
        """Committed level of every core in a cycle, from the software
        limits and the hot level as written, with external hot held."""
        floor, ceiling = cc.sw_limits(self.regs, cycle - LIMIT_TO_COMMIT,
                                      self.cores)
        hot = self.regs.at(cc.THERM_HOT, cycle - HOT_TO_COMMIT + 1) & 0xF
        return [min(floor[c], ceiling[c], hot) for c in range(self.cores)]

    def run_levels(self, run):
        writes = self.hot_writes()
        if self.power or not writes or \
                run <= writes[0][0] + HOT_TO_COMMIT:
            return super().run_levels(run)
        return self.pinned_levels(run), False

    def thermal_caps(self, cycle):
        """Caps of the trip rule, lowered to the hot level written on the
        bus once external hot is held (from the first THERM_HOT write)."""
        caps = super().thermal_caps(cycle)
        writes = self.hot_writes()
        if caps is None or not writes or cycle - 1 <= writes[0][0]:
            return caps
        hot = self.regs.at(cc.THERM_HOT, cycle - 1) & 0xF
        return [min(cap, hot) for cap in caps]

    def hot_writes(self):
        """(completion cycle, level) of every THERM_HOT write."""
        return [(cycle, data & 0xF) for cycle, addr, data, _
                in sorted(self.seg.writes) if addr == cc.THERM_HOT]


def check_requests(checker, faults):
    """Every core must request a clock level at or below the hot level
    after each lowering write, and none of those requests may come before
    the committed levels change."""
    writes = checker.hot_writes()
    checked = 0
    for index, (cycle, level) in enumerate(writes):
        if level >= 15:
            continue
        until = writes[index + 1][0] if index + 1 < len(writes) else \
            checker.end

        # A cap lifted again within a few cycles may never reach the clocks
        if until - cycle < REQUEST_SPAN:
            continue
        change = cycle + HOT_TO_COMMIT
        for core in range(checker.cores):
            lowered = [when for when, kind, c, value in checker.seg.events
                       if kind == "creq" and c == core and value <= level and
                       cycle < when < until]
            if not lowered:
                faults.append(f"core {core}: no clock request at or below "
                              f"level {level} after the write in cycle {cycle}")
            elif lowered[0] < change:
                faults.append(f"core {core}: clock request in cycle "
                              f"{lowered[0]}, before the levels commit in "
                              f"cycle {change}")
        checked += 1
    return checked


def check_log(path):
    """Compare every predictor term read with the model; return faults."""
    log = cc.Log(path)
    faults = []
    segment = log.segments[-1]
    checker = LevelChecker(log, segment)

    # Under Power the floor is 0, so the levels follow the model's targets
    checker.power = path.name.startswith("power_")
    checker.check_banks()

    # Model every period, the hot cap included
    checker.fault_from = checker.end
    checker.run()
    print(f"check_sampling: {path.name}: {checker.stats['alloc']} allocations "
          f"with {checker.stats['alloc_values']} values compared, "
          f"{checker.stats['alloc_skipped']} read but not decided, "
          f"{checker.stats['pkg_exact']} grant reads equal to the model",
          flush=True)
    if checker.stats["alloc"] < 10:
        checker.fail("fewer than 10 allocations compared with the model")
    faults += checker.faults
    checker.faults = []
    lowered = check_requests(checker, faults)
    print(f"check_sampling: {path.name}: {lowered} lowering writes, clock "
          f"requests of every core checked", flush=True)

    # Compare from the first hot write on, which follows the pinning writes
    writes = checker.hot_writes()
    if not writes:
        return faults + ["no THERM_HOT write logged"]
    first = writes[0][0] + HOT_TO_COMMIT
    changes = [cycle + HOT_TO_COMMIT for cycle, level in writes[1:]
               if level < 15]
    covered = {offset: 0 for offset in OFFSETS}
    compared = 0
    for period in checker.valid:
        start = period["T"]
        reads = checker.delta_reads.get(start)
        if not reads:
            continue
        index = bisect.bisect_right(checker.publish_cycles, start) - 1
        if index < 0 or checker.publish_cycles[index] < period["rise"]:
            continue
        publish, run = checker.publishes[index]
        if run <= first:
            continue
        model = checker.predict(publish, run)
        if model is None:
            faults.append(f"period at {start}: predictor run at {run} not "
                          f"decided")
            continue
        (pkg, rails), _ = model
        expected = {("pkg", 0): pkg}
        expected.update({("rail", r): v for r, v in enumerate(rails)})
        offset = min((change - run for change in changes),
                     key=abs, default=None)
        near = offset in covered
        wrong = [(key, value, expected[key]) for key, value
                 in sorted(reads.items()) if value != expected[key]]
        compared += 1
        if near:
            covered[offset] += 1
            other = checker.pinned_levels(run - 1)[0]
            print(f"check_sampling: run at {run}, levels change at offset "
                  f"{offset:+d}, first-cycle level "
                  f"{checker.pinned_levels(run)[0]} (cycle before {other}), "
                  f"package delta read {reads.get(('pkg', 0))}, model {pkg}",
                  flush=True)
        for (kind, number), value, model_value in wrong:
            name = "package" if kind == "pkg" else f"rail {number}"
            faults.append(f"period at {start}: {name} delta read {value}, "
                          f"model {model_value} with the levels of the "
                          f"first cycle {run}"
                          + (f" (levels change at offset {offset:+d})"
                             if near else ""))
        faults += checker.faults
        checker.faults = []
    # Under Power the change is aimed at the demand pass, whose bank the
    # allocations compared above use
    if checker.power:
        covered = {offset: 0 for offset in OFFSETS}
        for run, _, swap in checker.timeline.demands:
            offset = min((change - run for change in changes), key=abs,
                         default=None)
            if offset in covered and swap is not None:
                covered[offset] += 1
                print(f"check_sampling: demand pass at {run}, levels change "
                      f"at offset {offset:+d}, bank in force from {swap}",
                      flush=True)
    missing = [offset for offset, count in covered.items() if count == 0]
    print(f"check_sampling: {path.name}: {compared} periods of predictor "
          f"terms compared, runs by offset of the level change "
          f"{dict(covered)}", flush=True)
    if missing:
        faults.append(f"no predictor run with the levels changing at offsets "
                      f"{missing}")
    if compared < 10:
        faults.append(f"only {compared} periods of predictor terms compared")
    return faults


def check_decided(path):
    """Run the control-path check and fail any allocation or predictor
    term read that the model did not decide; return faults."""
    stats, count, faults = cc.check_log(path)
    skipped = stats.get("alloc_skipped", 0)
    undecided = stats.get("pred_undecided", 0)
    print(f"check_sampling: {path.name}: {stats.get('alloc', 0)} allocations "
          f"and {stats.get('pred_exact', 0) + stats.get('pred_fail', 0)} "
          f"periods of predictor terms compared, {skipped} allocations read "
          f"but not decided, {undecided} predictor terms not decided",
          flush=True)
    if skipped:
        faults.append(f"{skipped} allocations read but not decided")
    if undecided:
        faults.append(f"{undecided} periods of predictor terms not decided")
    if count == 0:
        faults.append("no device events logged")
    return faults


def main():
    """Check the logs of the named tests."""
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--levels", nargs="*", default=[],
                        help="tests whose predictor terms are checked on the "
                             "committed levels written on the bus")
    parser.add_argument("--decided", nargs="*", default=[],
                        help="tests whose every allocation and predictor "
                             "term read must be decided by the model")
    args = parser.parse_args()
    build_dir = os.environ.get("MSK_BUILD_DIR")
    if not build_dir:
        print("check_sampling: MSK_BUILD_DIR is not set")
        return 1
    failed = False
    for tests, check in ((args.levels, check_log),
                         (args.decided, check_decided)):
        for test in tests:
            paths = sorted((Path(build_dir) / "top").glob(f"{test}_*.log"))
            if not paths:
                print(f"check_sampling: no log of test {test}")
                failed = True
            for path in paths:
                print(f"check_sampling: checking {path.name}", flush=True)
                faults = check(path)
                for text in faults[:20]:
                    print(f"check_sampling: FAIL {text}")
                failed |= bool(faults)
    print("check_sampling: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
