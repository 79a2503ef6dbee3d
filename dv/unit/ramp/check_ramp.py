#!/usr/bin/env python3
"""Ramp limiter trace against the reference model"""

import argparse
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.unit.ramp.ramp_model import (  # noqa: E402
    CORES_PER_RAIL, NUM_CLASSES, NUM_LEVELS, RESET_HOLD, RampConfig,
    RampInputs, RampModel, latency_bound, request_bound, step_of)

BUILDS = {"large": (64, 8), "small": (16, 2)}
CASES = ("reset", "random", "burst", "starve")
SETTLE_CYCLES = 64
MAX_REPORTS = 12
failures = []


def fail(text):
    failures.append(text)
    if len(failures) <= MAX_REPORTS:
        print(f"check_ramp: MISMATCH {text}")


def split(text, count, width):
    value = int(text, 16)
    return [(value >> (k * width)) & ((1 << width) - 1) for k in range(count)]


def read_trace(path, cores, rails):
    """Per-cycle inputs, seen outputs and burst marks."""
    rows = []
    bursts = []
    cfg = None
    levels = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split()
        kind = words[0]
        if kind == "c":
            cfg = RampConfig(max=int(words[1], 16), size=int(words[2], 16),
                             rate=int(words[3], 16), time=int(words[4], 16),
                             steps=split(words[5], NUM_LEVELS, 24),
                             age=int(words[6], 16))
        elif kind == "l":
            levels = [split(word, cores, 4) for word in words[1:7]]
        elif kind == "s":
            cycle, rst_n = int(words[1]), int(words[2])
            bits = [split(word, cores, 1) for word in words[3:12]]
            seen = {
                "grant": bits[6:9],
                "hold": split(words[12], cores, 1),
                "waiting": split(words[13], rails, 5),
                "longest": split(words[14], rails, 16),
                "active": split(words[15], rails, 4),
                "tokens": split(words[16], rails, 27),
            }
            # warm_rst is an optional last word, 0 when absent
            warm = int(words[17]) if len(words) > 17 else 0
            inputs = RampInputs(rst_n=rst_n, req=bits[0:3],
                                from_level=levels[0::2],
                                to_level=levels[1::2], full=bits[3:6],
                                cfg=cfg, warm_rst=warm)
            if cycle != len(rows):
                raise ValueError(f"{path}:{number}: cycle {cycle} out of "
                                 "order")
            rows.append((inputs, seen))
        elif kind == "b":
            bursts.append((int(words[1]), int(words[2])))
        else:
            raise ValueError(f"{path}:{number}: unknown line {line[:20]}")
    return rows, bursts


def rail_grants(grant, rail):
    """Requester indices of a rail granted in one cycle."""
    first = rail * CORES_PER_RAIL
    return [k * CORES_PER_RAIL + c - first
            for k in range(NUM_CLASSES)
            for c in range(first, first + CORES_PER_RAIL) if grant[k][c]]


def check_invariants(case, rows, rails):
    """Rules that hold whatever the exact timing, on the logged outputs."""
    last_grant = [None] * rails
    counts = {"grants": 0, "full": 0, "cut": 0, "slot_wait": 0,
              "withdrawn": 0}
    for t, (inputs, seen) in enumerate(rows):
        for rail in range(rails):
            if inputs.rst_n and seen["tokens"][rail] > inputs.cfg.size:
                counts["cut"] += 1
            if (inputs.rst_n and seen["waiting"][rail]
                    and seen["active"][rail] >= max(inputs.cfg.max, 1)):
                counts["slot_wait"] += 1
            won = rail_grants(seen["grant"], rail)
            if t and inputs.rst_n:
                first = rail * CORES_PER_RAIL
                before = rows[t - 1]
                counts["withdrawn"] += sum(
                    1 for k in range(NUM_CLASSES)
                    for c in range(first, first + CORES_PER_RAIL)
                    if before[0].req[k][c] and not inputs.req[k][c]
                    and not before[1]["grant"][k][c])
            if not won:
                continue
            counts["grants"] += len(won)
            for index in won:
                kind, core = index // 8, rail * 8 + index % 8
                if not inputs.req[kind][core]:
                    fail(f"{case}: cycle {t} rail {rail}: grant of class {kind} "
                         f"core {core} without its request")
            if len(won) > 1:
                fail(f"{case}: cycle {t} rail {rail}: {len(won)} grants")
            if last_grant[rail] is not None and t - last_grant[rail] < 3:
                fail(f"{case}: cycle {t} rail {rail}: grants {t - last_grant[rail]} "
                     "cycles apart")
            last_grant[rail] = t
            if t < 4 or not all(rows[t - b][0].rst_n for b in range(5)):
                continue

            # The decision two cycles back saw enough tokens or a full bucket
            decision, _ = rows[t - 2]
            tokens = rows[t - 2][1]["tokens"][rail]
            request = rows[t - 4][0]
            for index in won:
                kind, core = index // 8, rail * 8 + index % 8
                step = step_of(request.cfg, request.full[kind][core],
                               request.from_level[kind][core],
                               request.to_level[kind][core])
                if step > tokens:
                    counts["full"] += 1
                if step > tokens and tokens < decision.cfg.size:
                    fail(f"{case}: cycle {t} rail {rail}: step {step} granted "
                         f"with {tokens} tokens of {decision.cfg.size}")
            limit = max(decision.cfg.max, 1)
            if seen["active"][rail] > limit:
                fail(f"{case}: cycle {t} rail {rail}: {seen['active'][rail]} "
                     f"slots in use, limit {limit}")
    return counts


def check_bursts(case, rows, bursts, cores):
    """Every request of a burst granted within the chapter's bound."""
    for start, limit in bursts:
        cfg = rows[start][0].cfg
        bound = latency_bound(cfg)
        if bound != limit:
            fail(f"{case}: burst at {start}: testbench bound {limit}, "
                 f"model bound {bound}")
        last = None
        pending = {(k, c) for k in range(NUM_CLASSES) for c in range(cores)}
        for t in range(start, min(len(rows), start + bound + 1)):
            for k, c in list(pending):
                if rows[t][1]["grant"][k][c]:
                    pending.discard((k, c))
                    last = t - start
        if pending:
            fail(f"{case}: burst at {start}: {len(pending)} requests not "
                 f"granted within {bound} cycles")
        print(f"check_ramp: {case}: burst at cycle {start} (MAX {cfg.max}, "
              f"TIME {cfg.time}, SIZE {cfg.size:#x}, RATE {cfg.rate:#x}): "
              f"last grant after {last} of {bound} cycles")


def check_requests(case, rows, cores):
    """Every request granted within W of the chapter.

    A request counts when no register changed and no reset ended in the
    SETTLE_CYCLES before its raise, so every slot in use was taken with the
    present TIME, and none changes until its grant. After a reset with
    warm_rst high the slots are held for the longest hold first. Each
    withdrawal on the rail while a request waits lengthens its W by two.
    """
    settled_from = 0
    raised = {}
    extra = {}
    checked = 0
    longest = (0, None)
    for t, (inputs, seen) in enumerate(rows):
        if t and (not inputs.rst_n or inputs.cfg != rows[t - 1][0].cfg):
            hold = RESET_HOLD if (not inputs.rst_n and inputs.warm_rst) else 0
            settled_from = t + 1 + hold + SETTLE_CYCLES
            raised = {key: None for key in raised}
        bound = request_bound(inputs.cfg)

        # Withdrawals of this cycle lengthen the bound of the rail's other requests
        if t and inputs.rst_n:
            previous = rows[t - 1]
            for k in range(NUM_CLASSES):
                for c in range(cores):
                    if (previous[0].req[k][c] and not inputs.req[k][c]
                            and not previous[1]["grant"][k][c]):
                        for key in raised:
                            if key[1] // CORES_PER_RAIL == c // CORES_PER_RAIL:
                                extra[key] = extra.get(key, 0) + 2
        for k in range(NUM_CLASSES):
            for c in range(cores):
                key = (k, c)
                if not inputs.req[k][c]:
                    raised.pop(key, None)
                    extra.pop(key, None)
                    continue
                if key not in raised:
                    raised[key] = t if t >= settled_from else None
                    extra[key] = 0
                start = raised[key]
                if start is None or bound is None:
                    continue
                limit = bound + extra.get(key, 0)
                if seen["grant"][k][c]:
                    checked += 1
                    if t - start > longest[0]:
                        longest = (t - start, limit)
                    raised[key] = None
                if t - start > limit:
                    fail(f"{case}: cycle {t}: request of class {k} core {c} "
                         f"raised at {start} exceeds W = {limit}")
                    raised[key] = None
        for k in range(NUM_CLASSES):
            for c in range(cores):
                if seen["grant"][k][c]:
                    raised.pop((k, c), None)
    print(f"check_ramp: {case}: {checked} grants checked against W, longest "
          f"wait {longest[0]} cycles (W {longest[1]})")
    if not checked:
        fail(f"{case}: no grant checked against W")
    return longest


def check_case(build_dir, case, cores, rails):
    path = build_dir / "ramp" / case / "trace"
    if not path.is_file():
        fail(f"{case}: no trace, the simulation did not run")
        return
    rows, bursts = read_trace(path, cores, rails)
    model = RampModel(cores, rails)
    reset_seen = False
    compared = 0
    grants = 0
    for t, (inputs, seen) in enumerate(rows):
        want = model.cycle(inputs)
        if want.grant != seen["grant"]:
            for k in range(NUM_CLASSES):
                for c in range(cores):
                    if want.grant[k][c] != seen["grant"][k][c]:
                        fail(f"{case}: cycle {t}: grant of class {k} core "
                             f"{c} is {seen['grant'][k][c]}, expected "
                             f"{want.grant[k][c]}")
        grants += sum(map(sum, want.grant))
        if inputs.rst_n and reset_seen:
            compared += 1
            for name in ("hold", "waiting", "longest", "active", "tokens"):
                if getattr(want, name) != seen[name]:
                    fail(f"{case}: cycle {t}: {name} {seen[name]}, "
                         f"expected {getattr(want, name)}")
        reset_seen = reset_seen or not inputs.rst_n
    print(f"check_ramp: {case}: {len(rows)} cycles, {grants} grants and "
          f"the status of {compared} cycles against the model")
    counts = check_invariants(case, rows, rails)
    print(f"check_ramp: {case}: {counts['grants']} grants checked for "
          f"tokens, slots and spacing, {counts['full']} of them from a full "
          f"bucket; {counts['slot_wait']} rail cycles waited for a slot, "
          f"{counts['cut']} held tokens above a lowered size, "
          f"{counts['withdrawn']} requests withdrawn")
    check_bursts(case, rows, bursts, cores)
    longest = check_requests(case, rows, cores)
    if case.startswith("starve") and longest[0] <= rows[-1][0].cfg.age:
        fail(f"{case}: no request waited past the age limit")
    if grants == 0:
        fail(f"{case}: no grant")

    # Conditions each case is meant to reach
    goals = {"random": ("full", "slot_wait", "cut"),
             "burst": ("full", "slot_wait"),
             "withdraw": ("withdrawn",)}.get(case.rsplit("_", 1)[0], ())
    for goal in goals:
        if not counts[goal]:
            fail(f"{case}: never reached {goal}")
    if case.startswith("burst") and not bursts:
        fail(f"{case}: no burst in the trace")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--cases", nargs="+", default=list(CASES),
                        help="trace cases to check, without the build")
    options = parser.parse_args()
    build_dir = Path(os.environ.get("MSK_BUILD_DIR", "build/test"))
    cores, rails = BUILDS[options.build]
    for name in options.cases:
        case = f"{name}_{options.build}"
        try:
            check_case(build_dir, case, cores, rails)
        except Exception as error:  # a crash in one case fails the test
            fail(f"{case}: {error!r}")
    print(f"check_ramp: {len(failures)} failures")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
