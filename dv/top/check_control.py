#!/usr/bin/env python3
"""Offline check of the control path seen by the top-level tests."""

import argparse
import bisect
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import msk_control_model as cm  # noqa: E402
from dv.model import msk_est_model as em  # noqa: E402

PERIOD = 450
ALLOC_LIMIT = 200
COMMIT_DELAY = {"large": 152, "small": 48}
STATE_LIMIT = 64

# The specification gives no bound on when the predictor finishes after a
# commit. Take 300 cycles, which covers the commit work, one allocation of
# at most 200 cycles and a predictor pass with room to spare.
PRED_MAX = 300

# Register addresses
CTRL = 0x08
PKG_POWER = 0x1C
PKG_GRANT = 0x20
THERM_TRIP = 0x84
THERM_CRIT = 0x88
THERM_HOT = 0x8C
CAP_PKG_LIMIT = 0xA0
CAP_THERM_LIMIT = 0xA4
CAP_PKG_GAIN = 0xA8
CAP_RAIL_GAIN = 0xAC
CAP_THERM_GAIN = 0xB0
CAP_PKG_MAX = 0xB4
CAP_RAIL_MAX = 0xB8
CAP_CORE_MAX = 0xBC
CAP_RAIL_LIMIT = 0xC0
ALLOC_WAKE = 0xE0
ALLOC_MIN = 0xE4
SEQ_VREG_TIMEOUT = 0x108
SEQ_CLK_TIMEOUT = 0x10C
SEQ_SW_LIMIT = 0x140
OP_POINT = 0x180
CORE_BASE = 0x4000
RAIL_BASE = 0x5000
STRIDE = 0x20
CORE_LEVEL = 0x14
CORE_BUDGET = 0x18
CORE_THERM_BUDGET = 0x1C
RAIL_BUDGET = 0x18

RESET_VALUES = {
    CTRL: 0, CAP_PKG_LIMIT: 0x3FFFFFFF, CAP_THERM_LIMIT: 0x3FF,
    CAP_PKG_GAIN: 0, CAP_RAIL_GAIN: 0, CAP_THERM_GAIN: 0,
    CAP_PKG_MAX: 0x3FFFFFFF, CAP_RAIL_MAX: 0x3FFFFFFF,
    CAP_CORE_MAX: 0xFFFFFF, ALLOC_WAKE: 0, ALLOC_MIN: 0,
    THERM_TRIP: 0x3FF, THERM_CRIT: 0x3FF, THERM_HOT: 0,
    SEQ_VREG_TIMEOUT: 0x1000, SEQ_CLK_TIMEOUT: 0x1000,
}


class Segment:
    """Everything logged between two resets of the block."""

    def __init__(self, start):
        self.start = start
        self.end = None
        self.writes = []
        self.reads = []
        self.temps = {}
        self.windows = []
        self.events = []


class Log:
    """Parsed log of one test run."""

    def __init__(self, path):
        self.build = "small"
        self.num_cores = self.num_rails = self.num_events = 0
        self.banks = {}
        self.events = []
        self.op_vmin = None
        self.slew = self.settle = None
        self.segments = [Segment(0)]
        self._parse(path)

    def _parse(self, path):
        segment = self.segments[0]
        window = None
        with open(path, encoding="ascii") as source:
            for line in source:
                words = line.split()
                if not words:
                    continue
                kind = words[0]
                if kind == "build":
                    self.build = words[1]
                    self.num_cores = int(words[3])
                    self.num_rails = int(words[5])
                    self.num_events = int(words[7])
                elif kind == "bank":
                    bank = self.banks.setdefault(int(words[1]), {})
                    if words[2] == "ret":
                        bank["ret"] = int(words[3])
                        bank["coef"] = [int(w) for w in words[5:]]
                    else:
                        bank[words[2]] = [int(w) for w in words[3:]]
                elif kind == "optable":
                    self.op_vmin = [int(w) for w in words[1:]]
                elif kind == "seqcfg":
                    self.slew = int(words[2])
                    self.settle = int(words[4])
                elif kind == "reset":
                    cycle = int(words[1])
                    self.events.append((cycle, "reset", 0, 0))
                    segment.end = cycle
                    segment = Segment(cycle)
                    self.segments.append(segment)
                    window = None
                elif kind == "event":
                    event = (int(words[1]), words[2], int(words[3]),
                             int(words[4]))
                    self.events.append(event)
                    segment.events.append(event)
                elif kind == "write":
                    segment.writes.append((int(words[1]), int(words[2], 16),
                                           int(words[3], 16),
                                           int(words[4], 16)))
                elif kind == "read":
                    segment.reads.append((int(words[1]), int(words[2], 16),
                                          int(words[3], 16)))
                elif kind == "temps":
                    segment.temps[int(words[1])] = [int(w)
                                                    for w in words[2:]]
                elif kind == "window":
                    window = {"index": int(words[1]),
                              "close": int(words[3]),
                              "bank": int(words[5]),
                              "vsum": [0] * self.num_rails,
                              "v2sum": [0] * self.num_rails,
                              "steady": True,
                              "powered": [0] * self.num_cores,
                              "temp": [0] * self.num_cores,
                              "counts": [[0] * self.num_events
                                         for _ in range(self.num_cores)]}
                    segment.windows.append(window)
                elif kind == "rail" and window is not None:
                    rail = int(words[1])
                    window["vsum"][rail] = int(words[3])
                    window["v2sum"][rail] = int(words[5])
                    window["steady"] &= words[7] == "1"
                elif kind == "core" and window is not None:
                    core = int(words[1])
                    window["powered"][core] = int(words[3])
                    window["temp"][core] = int(words[5])
                    window["counts"][core] = [int(w) for w in words[7:]]

    def est_bank(self, tag):
        """Estimator bank of a logged tag."""
        data = self.banks[tag]
        return em.Bank(coef=data["coef"], level_freq=data["freq"],
                       level_freq_inv=data["freqinv"],
                       leak_grid=data["leak"], ret_frac=data["ret"])


class Registers:
    """Register images over time, rebuilt from the accepted writes."""

    def __init__(self, writes):
        self.history = {}
        image = {}
        for cycle, addr, data, strobes in sorted(writes):
            old = image.get(addr, self.reset_value(addr))
            mask = 0
            for lane in range(4):
                if strobes >> lane & 1:
                    mask |= 0xFF << (8 * lane)
            value = (old & ~mask) | (data & mask)
            image[addr] = value
            # A write that completes at the end of a cycle acts from the next
            self.history.setdefault(addr, ([], []))
            self.history[addr][0].append(cycle + 1)
            self.history[addr][1].append(value)

    @staticmethod
    def reset_value(addr):
        if addr in RESET_VALUES:
            return RESET_VALUES[addr]
        if SEQ_SW_LIMIT <= addr < OP_POINT:
            return 0xF0F0F0F0
        if CAP_RAIL_LIMIT <= addr < CAP_RAIL_LIMIT + 0x20:
            return 0x7FFFFFF
        return 0

    def at(self, addr, cycle):
        """Value of a register in a cycle."""
        cycles, values = self.history.get(addr, ([], []))
        index = bisect.bisect_right(cycles, cycle) - 1
        return values[index] if index >= 0 else self.reset_value(addr)

    def changed_near(self, addrs, cycle, before, after):
        """Whether a write to one of addrs acts within the given span."""
        for addr in addrs:
            for when in self.history.get(addr, ([], []))[0]:
                if cycle - before <= when <= cycle + after:
                    return True
        return False


def sw_limits(regs, cycle, num_cores):
    """Software floors and ceilings in a cycle."""
    floor = []
    ceiling = []
    for core in range(num_cores):
        word = regs.at(SEQ_SW_LIMIT + 4 * (core // 4), cycle)
        byte = word >> (8 * (core % 4)) & 0xFF
        floor.append(byte & 0xF)
        ceiling.append(byte >> 4)
    return floor, ceiling


class ScopeChain:
    """Candidate states (integrator, high, low) of one PI controller."""

    def __init__(self):
        self.states = None

    def start(self, top):
        self.states = {(top, False, False)}

    def step(self, inputs, kp, ki, top, core_scope, observed,
             interval=False):
        """Run one period; return (verdict, expected outputs).

        ``inputs`` is a list of (error, saturated, floored). The verdict is
        'exact' when the model leaves one value and it was read, 'one-of'
        when the read value is among several, 'fail', 'unread' or
        'unknown' when the model has no state or no inputs.

        With ``interval`` the errors are the ends of a range. The output and
        the new state rise with the error, so a read value between the
        lowest and the highest output passes, and the state is kept only
        where both ends agree on it.
        """
        if not inputs:
            self.states = None
            return "unknown", set()
        if self.states is None:
            if not interval or kp == 0:
                self._anchor(inputs, kp, top, core_scope, observed)
            return "unknown", set()
        results = {}
        for state in self.states:
            for error, saturated, floored in inputs:
                scope = cm.PiScope(*state)
                out = cm.pi_step(scope, error, kp, ki, top, core_scope,
                                 saturated, floored)
                results.setdefault(out, set()).add(
                    (scope.integrator, scope.high, scope.low))
        expected = set(results)
        if interval:
            merged = set().union(*results.values())
            self.states = merged if len(merged) == 1 else None
            if observed is None:
                return "unread", expected
            if not min(expected) <= observed <= max(expected):
                return "fail", expected
            if self.states is None and kp == 0:
                self._anchor(inputs, kp, top, core_scope, observed)
            return ("exact" if len(expected) == 1 else "one-of"), expected
        if observed is None:
            merged = set().union(*results.values())
            self.states = merged if len(merged) <= STATE_LIMIT else None
            return "unread", expected
        if observed in results:
            self.states = results[observed]
            return ("exact" if len(expected) == 1 else "one-of"), expected
        self._anchor(inputs, kp, top, core_scope, observed)
        return "fail", expected

    def _anchor(self, inputs, kp, top, core_scope, observed):
        """Take the state from an unclamped output, where one was read."""
        self.states = None
        if observed is None or not 0 < observed < top:
            return
        states = set()
        for error, _, _ in inputs:
            proportional = ((kp * error) << 6 if core_scope
                            else (kp * error) >> 8)
            integrator = observed - proportional
            if 0 <= integrator <= top:
                states.add((integrator, False, False))
        self.states = states or None


class Checker:
    """Control-path model run over one segment of a log."""

    def __init__(self, log, segment):
        self.log = log
        self.seg = segment
        self.cores = log.num_cores
        self.rails = log.num_rails
        self.scopes = 1 + self.rails + self.cores
        self.regs = Registers(segment.writes)
        self.faults = []
        self.stats = {"alloc": 0, "alloc_values": 0, "levels": 0,
                      "budgets": 0, "est_levels": 0, "alloc_skipped": 0,
                      "pkg_exact": 0, "pkg_oneof": 0, "pkg_unknown": 0,
                      "rail_exact": 0, "rail_oneof": 0, "therm_exact": 0,
                      "therm_oneof": 0, "scope_unknown": 0}
        self.end = segment.end
        if self.end is None:
            self.end = 1 + max([c for c, _, _, _ in segment.writes] +
                               [c for c, _, _ in segment.reads] +
                               [c for c, _, _, _ in segment.events] +
                               list(segment.temps) + [segment.start])
        self._timeline()
        self._windows()
        self._observations()

    # Timing of periods, commits and faults

    def _timeline(self):
        seg = self.seg
        delay = 1 + self.rails + self.cores + 10
        self.periods = []
        enabled = False
        rise = None
        changes = [(c + 1, (d & 1) == 1) for c, a, d, s in sorted(seg.writes)
                   if a == CTRL and s & 1]
        changes.append((self.end, False))
        for when, level in changes:
            if level and not enabled:
                enabled = True
                rise = when
            elif not level and enabled:
                enabled = False
                start = rise + 1
                first = True
                while start < when:
                    valid = start + delay < when
                    self.periods.append({"T": start, "V": start + delay,
                                         "valid": valid, "first": first,
                                         "rise": rise})
                    first = False
                    start += PERIOD
        self.valid = [p for p in self.periods if p["valid"]]

        # Device faults end the fault-free model from their cycle on
        self.fault_from = self.end
        pending = {}
        for cycle, kind, index, _ in seg.events:
            if kind in ("vreq", "creq"):
                pending[(kind, index)] = cycle
            elif kind in ("vack", "cack"):
                req = "vreq" if kind == "vack" else "creq"
                start = pending.pop((req, index), None)
                limit = self.regs.at(SEQ_VREG_TIMEOUT if req == "vreq"
                                     else SEQ_CLK_TIMEOUT, cycle)
                if start is not None and cycle - start > limit:
                    self.fault_from = min(self.fault_from, start + limit)
        for (req, _), start in pending.items():
            limit = self.regs.at(SEQ_VREG_TIMEOUT if req == "vreq"
                                 else SEQ_CLK_TIMEOUT, start)
            if start + limit < self.end:
                self.fault_from = min(self.fault_from, start + limit)

        # Thermal caps other than 15 are outside the model here
        for cycle, addr, data, _ in seg.writes:
            if addr in (THERM_TRIP, THERM_CRIT, THERM_HOT) and \
                    data != RESET_VALUES[addr]:
                self.fault_from = min(self.fault_from, cycle)

    def _windows(self):
        seg = self.seg
        delay = COMMIT_DELAY[self.log.build]
        self.commits = []
        self.committed = []
        for window in seg.windows:
            commit = window["close"] + delay
            if commit < self.end:
                self.commits.append(commit)
                self.committed.append(window)
        self.estimates = {}

        # Acknowledged level of every core, from the device trace
        self.level_steps = [[] for _ in range(self.cores)]
        pending = {}
        for cycle, kind, index, value in seg.events:
            if kind == "creq":
                pending[index] = value
            elif kind == "cack" and index in pending:
                self.level_steps[index].append((cycle, pending.pop(index)))

    def estimate(self, w):
        """Fixed-point estimate of committed window w."""
        if w not in self.estimates:
            window = self.committed[w]
            inputs = em.Window(counts=window["counts"],
                               powered=window["powered"],
                               vsum=window["vsum"], v2sum=window["v2sum"],
                               temp=window["temp"])
            self.estimates[w] = em.estimate_fixed(
                inputs, self.log.est_bank(window["bank"]))
        return self.estimates[w]

    def window_levels(self, w):
        """(levels, unsure) of window w in its closing cycle."""
        close = self.committed[w]["close"]
        levels = []
        unsure = False
        for steps in self.level_steps:
            level = cm.TOP_LEVEL
            for cycle, value in steps:
                if cycle < close:
                    level = value
                if close - 3 <= cycle <= close + 1:
                    unsure = True
            levels.append(level)
        return levels, unsure

    def in_force(self, cycle):
        """Index of the committed window in force in a cycle, or -1."""
        return bisect.bisect_right(self.commits, cycle) - 1

    # Observed values

    def _observations(self):
        self.results = {}
        self.allocs = {}
        self.est_level_reads = []
        self.pkg_reads = {}
        starts = [p["T"] for p in self.periods]
        valids = [p["V"] for p in self.valid]
        for setup, addr, data in self.seg.reads:
            sample = setup + 1 if addr >= CORE_BASE else setup
            if addr == PKG_POWER:
                self.pkg_reads.setdefault(self.in_force(sample),
                                          set()).add(data & 0x3FFFFFFF)
                continue
            key = None
            if addr == PKG_GRANT:
                key = ("grant", 0, data & 0x3FFFFFFF)
            elif RAIL_BASE <= addr < RAIL_BASE + STRIDE * self.rails and \
                    (addr - RAIL_BASE) % STRIDE == RAIL_BUDGET:
                key = ("rail", (addr - RAIL_BASE) // STRIDE,
                       data & 0x3FFFFFFF)
            elif CORE_BASE <= addr < CORE_BASE + STRIDE * self.cores:
                core = (addr - CORE_BASE) // STRIDE
                word = (addr - CORE_BASE) % STRIDE
                if word == CORE_THERM_BUDGET:
                    key = ("therm", core, data & 0xFFFFFF)
                elif word in (CORE_BUDGET, CORE_LEVEL):
                    self._alloc_read(valids, sample, core, word, data)
                    if word == CORE_LEVEL:
                        self.est_level_reads.append(
                            (self.in_force(sample), core, data >> 20 & 0xF,
                             data >> 24 & 1))
            if key is None:
                continue

            # Capping results hold from the capping result to the next start
            index = bisect.bisect_right(valids, sample) - 1
            if index < 0:
                continue
            period = self.valid[index]
            after = bisect.bisect_right(starts, period["T"])
            end = starts[after] + 11 if after < len(starts) else self.end
            if sample < end:
                self.results.setdefault(period["T"], {})[key[:2]] = key[2]

    def _alloc_read(self, valids, sample, core, word, data):
        """Attribute a budget or level read to the allocation it shows."""
        index = bisect.bisect_left(valids, sample) - 1
        if index < 0:
            return
        period = self.valid[index]
        if sample <= period["V"] + ALLOC_LIMIT:
            return
        entry = self.allocs.setdefault(period["T"], {})
        if word == CORE_BUDGET:
            entry[("budget", core)] = data & 0xFFFFFF
        else:
            entry[("level", core)] = data >> 12 & 0xF
            entry[("reason", core)] = data >> 16 & 0x7

    # Model

    def alloc_config(self, w, cycle):
        """Allocator tables copied at the commit of window w."""
        bank = self.log.banks[self.committed[w]["bank"]]
        commit = self.commits[w]
        floor, ceiling = sw_limits(self.regs, cycle, self.cores)
        op_vmin = [self.regs.at(OP_POINT + 4 * level, commit) >> 8 & 0xFF
                   for level in range(cm.NUM_LEVELS)]
        return cm.AllocConfig(
            level_freq=bank["freq"], level_freq_inv=bank["freqinv"],
            leak_grid=bank["leak"], op_vmin=op_vmin,
            wake_activity=self.regs.at(ALLOC_WAKE, commit) & 0xFFFFFF,
            min_activity=self.regs.at(ALLOC_MIN, commit) & 0xFFFFFF,
            sw_floor=floor, sw_ceiling=ceiling)

    def activity(self, cfg, w):
        """a[c] of the grant-independent work on window w."""
        window = self.committed[w]
        levels, _ = self.window_levels(w)
        gated = [p < em.WINDOW_CYCLES for p in window["powered"]]
        return cm.activity_per_clock(cfg, self.estimate(w)["activity"],
                                     levels, gated)

    def fail(self, text):
        self.faults.append(text)

    def run(self):
        """Run the model over every period of the segment."""
        package = ScopeChain()
        rails = [ScopeChain() for _ in range(self.rails)]
        therms = [ScopeChain() for _ in range(self.cores)]
        flags = cm.empty_flags(self.cores, self.rails)
        known_flags = True
        rot = 0
        outcomes = []
        init_level = None
        for period in self.periods:
            start = period["T"]
            if start >= self.fault_from:
                break
            if init_level is None:
                init_level = self.regs.at(CTRL, start) >> 8 & 0xF
            seen = self.results.get(start, {})
            if period["first"]:
                package.start(self.regs.at(CAP_PKG_MAX, start) & 0x3FFFFFFF)
                for chain in rails:
                    chain.start(self.regs.at(CAP_RAIL_MAX, start)
                                & 0x3FFFFFFF)
                for chain in therms:
                    chain.start(self.regs.at(CAP_CORE_MAX, start) & 0xFFFFFF)
            grant, rail_budget, thermal = self.capping(
                period, package, rails, therms, flags, known_flags, seen,
                outcomes, init_level)
            if not period["valid"]:
                continue
            result = self.allocation(period, grant, rail_budget, thermal,
                                     rot)
            rot = (rot + 1) % self.cores
            outcomes.append((period, result))
            if result is None:
                known_flags = False
            else:
                flags = result
                known_flags = True
        return self.faults

    def capping(self, period, package, rails, therms, flags, known_flags,
                seen, outcomes, init_level):
        """Run every scope of one period; return the values the allocator
        sees (None where neither read nor decided)."""
        start = period["T"]
        regs = self.regs
        last = start
        pkg_limit = regs.at(CAP_PKG_LIMIT, last) & 0x3FFFFFFF
        therm_limit = regs.at(CAP_THERM_LIMIT, last) & 0x3FF
        gains = [regs.at(addr, last) for addr in
                 (CAP_PKG_GAIN, CAP_RAIL_GAIN, CAP_THERM_GAIN)]
        pkg_max = regs.at(CAP_PKG_MAX, last) & 0x3FFFFFFF
        rail_max = regs.at(CAP_RAIL_MAX, last) & 0x3FFFFFFF
        core_max = regs.at(CAP_CORE_MAX, last) & 0xFFFFFF

        def flag_inputs(saturated, floored):
            if known_flags:
                return [(saturated, floored)]
            return [(a, b) for a in (False, True) for b in (False, True)]

        # Package scope with every predictor candidate, on the estimate read
        # or, where the window's voltage is known to the cycle, the model's
        w = self.in_force(start)
        measured = [0]
        if w >= 0:
            reads = self.pkg_reads.get(w, set())
            model = int(self.estimate(w)["pkg_power"])
            if len(reads) == 1:
                measured = list(reads)
            elif self.committed[w]["steady"]:
                measured = [model]
            else:
                measured = [model - model // 32 - 0x10000,
                            model + model // 32 + 0x10000]
            if len(reads) > 1:
                self.fail(f"window {self.committed[w]['index']}: package "
                          f"power read as {sorted(reads)}")
        deltas = self.predictions(period, outcomes, init_level)
        inputs = []
        if deltas is not None:
            for pkg_delta, _ in deltas:
                for value in measured:
                    for saturated, floored in flag_inputs(
                            flags["pkg_saturated"], flags["pkg_floored"]):
                        inputs.append((pkg_limit - (value + pkg_delta),
                                       saturated, floored))
        verdict, expected = package.step(
            inputs, gains[0] & 0xFFFF, gains[0] >> 16, pkg_max, False,
            seen.get(("grant", 0)), len(measured) > 1)
        self.tally("pkg", verdict, f"period at {start}: grant",
                   seen.get(("grant", 0)), expected)
        grant = seen.get(("grant", 0))
        if grant is None and verdict == "unread" and len(expected) == 1:
            grant = next(iter(expected))

        # Rail scopes on the estimate's current, with a margin where the
        # window's voltage is not known to the cycle
        rail_budget = []
        for r in range(self.rails):
            limit = regs.at(CAP_RAIL_LIMIT + 4 * r, last) & 0x7FFFFFF
            inputs = []
            if w >= 0 and deltas is not None:
                current = int(self.estimate(w)["rail_current"][r])
                margin = 0 if self.committed[w]["steady"] else \
                    current // 32 + 0x10000
                for _, rail_delta in deltas:
                    for bound in (current - margin, current + margin):
                        for saturated, floored in flag_inputs(
                                flags["rail_saturated"][r],
                                flags["rail_floored"][r]):
                            inputs.append((limit - (bound + rail_delta[r]),
                                           saturated, floored))
            elif w < 0:
                inputs = [(limit, a, b) for a, b in flag_inputs(
                    flags["rail_saturated"][r], flags["rail_floored"][r])]
            observed = seen.get(("rail", r))
            verdict, expected = rails[r].step(
                inputs, gains[1] & 0xFFFF, gains[1] >> 16, rail_max, False,
                observed, True)
            self.tally("rail", verdict, f"period at {start}: rail {r} "
                       "budget", observed, expected)
            if observed is None and len(expected) == 1:
                observed = next(iter(expected))
            rail_budget.append(observed)

        # Thermal scopes on the filtered temperatures
        temps = self.seg.temps.get(start)
        thermal = []
        for c in range(self.cores):
            inputs = []
            if temps is not None:
                inputs = [(therm_limit - temps[c], a, b) for a, b in
                          flag_inputs(flags["thermal_saturated"][c],
                                      flags["thermal_floored"][c])]
            observed = seen.get(("therm", c))
            verdict, expected = therms[c].step(
                inputs, gains[2] & 0xFFFF, gains[2] >> 16, core_max, True,
                observed)
            self.tally("therm", verdict, f"period at {start}: core {c} "
                       "thermal budget", observed, expected)
            if observed is None and len(expected) == 1:
                observed = next(iter(expected))
            thermal.append(observed)
        return grant, rail_budget, thermal

    def tally(self, scope, verdict, label, observed, expected):
        if verdict == "exact":
            self.stats[f"{scope}_exact"] += 1
        elif verdict == "one-of":
            self.stats[f"{scope}_oneof"] += 1
        elif verdict == "fail":
            self.fail(f"{label} read {observed}, model "
                      f"{sorted(expected)[:4]}")
        elif verdict == "unknown" and observed is not None:
            self.stats["pkg_unknown" if scope == "pkg"
                       else "scope_unknown"] += 1

    def predictions(self, period, outcomes, init_level):
        """Candidate predictor deltas in force at a period start.

        The predictor's finishing cycle after a commit is not specified, only
        that it ends before the allocator's next jobs, so any commit whose
        predictor may be the latest one finished by the start is a
        candidate. Each is priced with the temperatures and targets of every
        allocation that may have been latched when it ran. Returns a sorted
        list of (pkg delta, rail deltas), or None when an input is unknown.
        """
        start = period["T"]
        rise = period["rise"]
        zero = (0, (0,) * self.rails)
        candidates = set()
        certain = False
        for w, commit in enumerate(self.commits):
            if commit >= start:
                break
            if commit + PRED_MAX <= start and commit + 1 >= rise:
                certain = True
            later = self.commits[w + 1] if w + 1 < len(self.commits) \
                else None
            if later is not None and later + PRED_MAX <= start:
                continue
            if commit + PRED_MAX < rise:
                continue
            for temps, targets, cycle in self.predictor_inputs(
                    commit, start, outcomes, init_level):
                if temps is None or targets is None:
                    return None
                delta = self.predict(w, temps, targets, cycle)
                candidates.add((delta[0], tuple(delta[1])))
        if not certain:
            candidates.add(zero)
        return sorted(candidates)

    def predictor_inputs(self, commit, start, outcomes, init_level):
        """(temperatures, targets, cycle) the predictor may have used."""
        chosen = [i for i, (p, _) in enumerate(outcomes)
                  if p["V"] <= commit]
        chosen = chosen[-1:] + [i for i, (p, _) in enumerate(outcomes)
                                if commit < p["V"] < min(commit + PRED_MAX,
                                                         start)]
        if not chosen:
            return [([0] * self.cores, [init_level] * self.cores, commit)]
        variants = []
        for i in chosen:
            period, result = outcomes[i]
            temps = self.seg.temps.get(period["V"])
            if i > 0:
                earlier = outcomes[i - 1][1]
                previous = earlier["level"] if earlier else None
            else:
                previous = [init_level] * self.cores
            variants.append((temps, result["level"] if result else None,
                             period["V"]))
            variants.append((temps, previous, period["V"]))
        return variants

    def predict(self, w, temps, targets, cycle):
        """Predictor deltas of window w with given temperatures and targets."""
        cfg = self.alloc_config(w, max(cycle, self.commits[w]))
        levels, _ = self.window_levels(w)
        committed = [min(max(targets[c], cfg.sw_floor[c]),
                         cfg.sw_ceiling[c]) for c in range(self.cores)]
        recip = [int(v) for v in self.estimate(w)["rail_recip"]]
        return cm.predict(cfg, self.activity(cfg, w), temps, levels,
                          committed, recip, self.rails)

    def allocation(self, period, grant, rail_budget, thermal, rot):
        """Allocate with the model and compare every value read."""
        valid = period["V"]
        seen = self.allocs.get(period["T"], {})
        w = self.in_force(valid)
        unsure = []
        if w < 0:
            unsure.append("no commit since reset")
        else:
            if any(abs(c - valid) <= 2 for c in self.commits):
                unsure.append("a commit within two cycles of the capping "
                              "result")
            if self.window_levels(w)[1]:
                unsure.append("a clock acknowledge at the window close")
        temps = self.seg.temps.get(valid)
        if temps is None:
            unsure.append("no temperatures logged")
        if grant is None or None in rail_budget or None in thermal:
            unsure.append("capping results neither read nor decided")
        limits = [SEQ_SW_LIMIT + 4 * i for i in range(self.cores // 4)]
        if self.regs.changed_near(limits, valid, 3, 2):
            unsure.append("a limit write at the capping result")
        if unsure:
            if seen:
                self.stats["alloc_skipped"] += 1
            return None
        cfg = self.alloc_config(w, valid)
        caps = ([cm.TOP_LEVEL] * self.cores,) * 3
        opstate = {"ceiling": [cm.TOP_LEVEL] * self.cores,
                   "core_fault": [False] * self.cores,
                   "rail_fault": [False] * self.rails}
        result = cm.allocate(cfg, self.activity(cfg, w), temps, caps,
                             opstate, grant, rail_budget, thermal, rot)
        if seen:
            self.stats["alloc"] += 1
        for (kind, core), value in sorted(seen.items()):
            model = result[kind][core]
            self.stats["alloc_values"] += 1
            if kind == "level":
                self.stats["levels"] += 1
            elif kind == "budget":
                self.stats["budgets"] += 1
            if model != value:
                self.fail(f"allocation at {valid}: core {core} {kind} read "
                          f"{value}, model {model} (grant {grant}, rot "
                          f"{rot})")
        return result

    def check_est_levels(self):
        """Levels and gating of the committed window read over APB."""
        for w, core, level, gated in self.est_level_reads:
            if w < 0 or self.commits[w] >= self.fault_from:
                continue
            levels, unsure = self.window_levels(w)
            window = self.committed[w]
            self.stats["est_levels"] += 1
            if not unsure and level != levels[core]:
                self.fail(f"window {window['index']}: core {core} EST_LEVEL "
                          f"read {level}, device trace {levels[core]}")
            if gated != (window["powered"][core] < em.WINDOW_CYCLES):
                self.fail(f"window {window['index']}: core {core} GATED "
                          f"read {gated}")


def check_log(path):
    """Return (statistics, device events, faults) for one log."""
    log = Log(path)
    faults = []
    totals = {}
    for segment in log.segments:
        if not segment.windows and not segment.reads:
            continue
        checker = Checker(log, segment)
        checker.check_est_levels()
        faults += checker.run()
        for name, value in checker.stats.items():
            totals[name] = totals.get(name, 0) + value
    if log.events and log.op_vmin is None:
        faults.append("device events logged with no op-point table")
    elif log.events:
        faults += cm.check_sequence(log.events, log.op_vmin, log.num_cores,
                                    log.slew or 0, log.settle or 0)
    return totals, len(log.events), faults


def main():
    """Check the logs of the named tests."""
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="+", help="test names, as logged")
    parser.add_argument("--compare", nargs="*", default=[],
                        help="tests that must compare allocations and "
                             "capping results with the model")
    args = parser.parse_args()

    build_dir = os.environ.get("MSK_BUILD_DIR")
    if not build_dir:
        print("check_control: MSK_BUILD_DIR is not set")
        return 1
    failed = False
    for test in args.tests:
        paths = sorted((Path(build_dir) / "top").glob(f"{test}_*.log"))
        if not paths:
            print(f"check_control: no log of test {test}")
            failed = True
            continue
        for path in paths:
            print(f"check_control: checking {path.name}", flush=True)
            stats, count, faults = check_log(path)
            print(f"check_control: {path.name}: {count} device events, "
                  f"{stats.get('alloc', 0)} allocations with "
                  f"{stats.get('alloc_values', 0)} values "
                  f"({stats.get('levels', 0)} levels, "
                  f"{stats.get('budgets', 0)} budgets, "
                  f"{stats.get('alloc_skipped', 0)} read but not decided), "
                  f"{stats.get('est_levels', 0)} window levels")
            print(f"check_control: {path.name}: grant exact "
                  f"{stats.get('pkg_exact', 0)}, one of the predictor "
                  f"candidates {stats.get('pkg_oneof', 0)}, undecided "
                  f"{stats.get('pkg_unknown', 0)}; rail budgets exact "
                  f"{stats.get('rail_exact', 0)}, one-of "
                  f"{stats.get('rail_oneof', 0)}; thermal budgets exact "
                  f"{stats.get('therm_exact', 0)}, one-of "
                  f"{stats.get('therm_oneof', 0)}; "
                  f"{len(faults)} faults")
            for text in faults[:20]:
                print(f"check_control: FAIL {text}")
            if faults or count == 0:
                failed = True
            if test in args.compare:
                compared = stats.get("pkg_exact", 0) + \
                    stats.get("pkg_oneof", 0)
                if stats.get("alloc", 0) < 10 or compared < 10:
                    print(f"check_control: FAIL {path.name}: fewer than 10 "
                          "allocations or grants compared with the model")
                    failed = True
    print("check_control: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
