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

# Cycles of an allocation job, from its first state to its last. It ends
# in the cycle before target.valid and starts two cycles after budget.valid.
ALLOC_JOB = {"large": 169, "small": 127}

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
CAP_PKG_DELTA = 0x1DC
CAP_RAIL_DELTA = 0x1E0
VREG_FAULT = 0x4C
CLK_TIMEOUT = 0x60
CLK_STRAY = 0x68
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
        self.filtered = {}
        self.publishes = []
        self.window_done = []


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
                elif kind == "tfilt":
                    segment.filtered.setdefault(int(words[2]), []).append(
                        (int(words[1]), int(words[3])))
                elif kind == "pred":
                    segment.publishes.append(int(words[1]))
                elif kind == "commit":
                    segment.window_done.append(int(words[1]))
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
        self.predicted = {}
        self.model_steady = {}
        self.level_cache = {}
        self.target_steps = []
        self.stats = {"alloc": 0, "alloc_values": 0, "levels": 0,
                      "budgets": 0, "est_levels": 0, "alloc_skipped": 0,
                      "pred_exact": 0, "pred_range": 0, "pred_fail": 0,
                      "pred_undecided": 0,
                      "pred_near_change": 0,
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
        self.rises = sorted({p["rise"] for p in self.periods})

        # Faults and ceilings of the sequencer, from the trace and the clears
        clears = []
        for cycle, addr, data, strobes in seg.writes:
            mask = sum(0xFF << (8 * lane) for lane in range(4)
                       if strobes >> lane & 1)
            data &= mask
            if addr == VREG_FAULT:
                bits = (data | data >> 8) & 0xFF
                clears += [(cycle, "rail", r) for r in range(self.rails)
                           if bits >> r & 1]
            elif CLK_TIMEOUT <= addr < CLK_STRAY + 8:
                base = 32 * ((addr - CLK_TIMEOUT) % 8 // 4)
                clears += [(cycle, "core", base + i) for i in range(32)
                           if data >> i & 1 and base + i < self.cores]
        self.opstate = cm.OpStateTrace(
            seg.start, self.end, self.cores, seg.events, clears,
            lambda c: self.regs.at(SEQ_VREG_TIMEOUT, c) & 0xFFFF,
            lambda c: self.regs.at(SEQ_CLK_TIMEOUT, c) & 0xFFFF)

        # Critical and external-hot caps are outside the model here
        self.fault_from = self.end
        for cycle, addr, data, _ in seg.writes:
            if addr in (THERM_CRIT, THERM_HOT) and \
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

        # Allocator jobs, from its schedule, checked against the design's strobes
        jobs = cm.allocator_jobs(self.cores, self.rails,
                                 ALLOC_JOB[self.log.build])
        self.publishes, self.target_valid = cm.allocator_schedule(
            seg.start, self.end, self.commits, [p["V"] for p in self.valid],
            jobs)
        self.publish_cycles = [c for c, _ in self.publishes]
        logged = [c for c in seg.window_done if c < self.end]
        if logged and logged != self.commits[:len(logged)]:
            first = next(i for i, (a, b) in enumerate(zip(logged, self.commits))
                         if a != b)
            self.fail(f"estimate commit in cycle {logged[first]}, the "
                      f"estimator's latency gives {self.commits[first]}")
        logged = [c for c in seg.publishes if c < self.end]
        model = [c for c in self.publish_cycles if c < self.end]
        if logged and logged != model:
            extra = sorted(set(logged) ^ set(model))[:4]
            self.fail(f"predictor updates differ from the allocator's "
                      f"schedule in cycles {extra}")
        self.pred_latency = []
        for cycle, run in self.publishes:
            w = self.in_force(run - 1)
            if w >= 0 and cycle < self.end:
                self.pred_latency.append(cycle - self.commits[w])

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
        self.delta_reads = {}
        starts = [p["T"] for p in self.periods]
        valids = [p["V"] for p in self.valid]
        for setup, addr, data in self.seg.reads:
            sample = setup + 1 if addr >= CORE_BASE else setup
            if addr == PKG_POWER:
                self.pkg_reads.setdefault(self.in_force(sample),
                                          set()).add(data & 0x3FFFFFFF)
                continue
            if addr == CAP_PKG_DELTA or \
                    CAP_RAIL_DELTA <= addr < CAP_RAIL_DELTA + 4 * self.rails:
                self._delta_read(valids, sample, addr, data)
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

    def _delta_read(self, valids, sample, addr, data):
        """Attribute a predictor term read to the capping result it shows.

        The terms are taken on the edge that ends the cycle of budget.valid,
        so a read whose setup cycle follows it shows that period's terms
        until the next capping result.
        """
        index = bisect.bisect_left(valids, sample) - 1
        if index < 0:
            return
        value = data - (1 << 32) if data >> 31 else data
        key = ("pkg", 0) if addr == CAP_PKG_DELTA else \
            ("rail", (addr - CAP_RAIL_DELTA) // 4)
        entry = self.delta_reads.setdefault(self.valid[index]["T"], {})
        if entry.setdefault(key, value) != value:
            self.fail(f"period at {self.valid[index]['T']}: {key[0]} "
                      f"predictor term read as {entry[key]} and {value}")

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
        self.target_steps = []
        for period in self.periods:
            start = period["T"]
            if start >= self.fault_from:
                break
            if not self.target_steps:
                # The first enable loads the initial level into every target
                init_level = self.regs.at(CTRL, start) >> 8 & 0xF
                self.target_steps.append((period["rise"] + 1,
                                          [init_level] * self.cores))
            seen = self.results.get(start, {})
            if period["first"]:
                package.start(self.regs.at(CAP_PKG_MAX, start) & 0x3FFFFFFF)
                for chain in rails:
                    chain.start(self.regs.at(CAP_RAIL_MAX, start)
                                & 0x3FFFFFFF)
                for chain in therms:
                    chain.start(self.regs.at(CAP_CORE_MAX, start) & 0xFFFFFF)
            grant, rail_budget, thermal = self.capping(
                period, package, rails, therms, flags, known_flags, seen)
            if not period["valid"]:
                continue
            result = self.allocation(period, grant, rail_budget, thermal,
                                     rot)
            rot = (rot + 1) % self.cores
            when = self.target_valid.get(period["V"])
            if when is not None:
                self.target_steps.append(
                    (when + 1, result["level"] if result else None))
            if result is None:
                known_flags = False
            else:
                flags = result
                known_flags = True
        return self.faults

    def capping(self, period, package, rails, therms, flags, known_flags,
                seen):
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

        # Package scope on the predictor terms and on the estimate read or,
        # where the window's voltage is known to the cycle, the model's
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
        deltas = self.period_deltas(period)
        inputs = []
        if deltas is not None:
            for value in measured:
                for saturated, floored in flag_inputs(
                        flags["pkg_saturated"], flags["pkg_floored"]):
                    inputs.append((pkg_limit - (value + deltas[0]),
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
                for bound in (current - margin, current + margin):
                    for saturated, floored in flag_inputs(
                            flags["rail_saturated"][r],
                            flags["rail_floored"][r]):
                        inputs.append((limit - (bound + deltas[1][r]),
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

    # Predictor terms

    def period_deltas(self, period):
        """Predictor terms of a period: the terms read, after a check
        against the model's prediction, or the model's where none were read.
        Returns (pkg delta, rail deltas) or None when neither is known."""
        model = self.model_deltas(period)
        read = self.delta_reads.get(period["T"], {})
        keys = [("pkg", 0)] + [("rail", r) for r in range(self.rails)]
        if read and model is not None:
            expected = dict(zip(keys, [model[0]] + list(model[1])))
            steady = self.model_steady.get(period["T"], True)
            wrong = []
            ranged = False
            for key in keys:
                if key not in read or read[key] == expected[key]:
                    continue
                # A rail term scales with the window's reciprocal voltage,
                # which the model knows only to a range in an unsteady window
                value, target = read[key], expected[key]
                if key[0] == "rail" and not steady and \
                        (value < 0) == (target < 0) and \
                        abs(value - target) <= abs(target) // 32 + 16:
                    ranged = True
                    continue
                wrong.append(key)
            for kind, index in wrong:
                name = "package" if kind == "pkg" else f"rail {index}"
                self.fail(f"period at {period['T']}: {name} predictor term "
                          f"read {read[(kind, index)]}, model "
                          f"{expected[(kind, index)]}")
            outcome = "pred_fail" if wrong else \
                "pred_range" if ranged else "pred_exact"
            self.stats[outcome] += 1
        elif read:
            self.stats["pred_undecided"] += 1
        if all(k in read for k in keys):
            return read[keys[0]], [read[k] for k in keys[1:]]
        return model

    def model_deltas(self, period):
        """Terms the capping loop latches at a period start by the model:
        the last predictor update by then, or 0 before the first update
        since the loop was enabled."""
        start = period["T"]
        index = bisect.bisect_right(self.publish_cycles, start) - 1
        if index < 0 or self.publish_cycles[index] < period["rise"]:
            return 0, [0] * self.rails
        if index not in self.predicted:
            self.predicted[index] = self.predict(*self.publishes[index])
        w = self.in_force(self.publishes[index][1] - 1)
        self.model_steady[start] = w < 0 or self.committed[w]["steady"]
        return self.predicted[index]

    def predict(self, cycle, run):
        """Deltas of the predictor run that started in cycle ``run``.

        Rail r is priced in cycle run + r, with each core's committed level
        as the sequencer showed it one cycle before and the rail's highest
        committed level as shown two cycles before.
        """
        w = self.in_force(run - 1)
        if w < 0 or cycle >= self.end:
            return None
        if self.opstate.changed_near(run, 4, self.rails + 1):
            self.stats["pred_near_change"] += 1
            return None
        valids = [p["V"] for p in self.valid]
        latched = bisect.bisect_left(valids, run) - 1
        if latched < 0:
            temps = [0] * self.cores
        else:
            temps = self.seg.temps.get(valids[latched])
        levels, unsure = self.window_levels(w)
        if temps is None or unsure:
            return None
        committed = [0] * self.cores
        rail_level = []
        for r in range(self.rails):
            members = range(r * cm.CORES_PER_RAIL,
                            min((r + 1) * cm.CORES_PER_RAIL, self.cores))
            now = self.priced_levels(run + r - 1)
            before = self.priced_levels(run + r - 2)
            if now is None or before is None:
                return None
            for c in members:
                committed[c] = now[c]
            rail_level.append(max(before[c] for c in members))
        cfg = self.alloc_config(w, self.commits[w])
        recip = [int(v) for v in self.estimate(w)["rail_recip"]]
        return cm.predict(cfg, self.activity(cfg, w), temps, levels,
                          committed, recip, self.rails, rail_level)

    def priced_levels(self, cycle):
        """Committed level of every core in a cycle, or the ceiling of a
        core with a fault on it or its rail; None when a target is unknown."""
        if cycle in self.level_cache:
            return self.level_cache[cycle]
        result = None
        source = cycle - 3
        index = bisect.bisect_right([w for w, _ in self.target_steps],
                                    source) - 1
        targets = self.target_steps[index][1] if index >= 0 else \
            [0] * self.cores
        caps = self.thermal_caps(source)
        if targets is not None and caps is not None:
            floor, ceiling = sw_limits(self.regs, source, self.cores)
            state = self.opstate.at(cycle)
            result = []
            for c in range(self.cores):
                if state["core_fault"][c] or \
                        state["rail_fault"][c // cm.CORES_PER_RAIL]:
                    result.append(state["ceiling"][c])
                else:
                    result.append(cm.committed_level(
                        targets[c], floor[c], ceiling[c], caps[c]))
        self.level_cache[cycle] = result
        return result

    def thermal_caps(self, cycle):
        """Thermal manager's cap of every core in a cycle, from the filtered
        temperatures of the cycle before; None when they were not logged."""
        word = self.regs.at(THERM_TRIP, cycle - 1)
        trip_limit = word & 0x3FF
        trip_level = word >> 16 & 0xF
        if trip_limit == RESET_VALUES[THERM_TRIP]:
            return [cm.TOP_LEVEL] * self.cores
        caps = []
        for c in range(self.cores):
            temp = self.temp_at(c, cycle - 1)
            if temp is None:
                return None
            caps.append(cm.thermal_cap(temp, trip_limit, trip_level))
        return caps

    def temp_at(self, core, cycle):
        """Filtered temperature that the block sees in a cycle."""
        steps = self.seg.filtered.get(core)
        if steps is None:
            return None
        index = bisect.bisect_right(steps, (cycle, 1 << 30)) - 1
        return steps[index][1] if index >= 0 else 0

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
        caps = self.thermal_caps(valid)
        if self.opstate.changed_near(valid, 3, 1):
            unsure.append("a fault or ceiling change at the capping result")
        if caps is None:
            unsure.append("a trip limit with no filtered temperatures logged")
        if unsure:
            if seen:
                self.stats["alloc_skipped"] += 1
            return None
        cfg = self.alloc_config(w, valid)
        caps = (caps, [cm.TOP_LEVEL] * self.cores,
                [cm.TOP_LEVEL] * self.cores)
        opstate = self.opstate.at(valid)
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
        totals["pred_updates"] = totals.get("pred_updates", 0) + \
            len(checker.pred_latency)
        totals["pred_latest"] = max([totals.get("pred_latest", 0)] +
                                    checker.pred_latency)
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
            print(f"check_control: {path.name}: predictor terms equal to "
                  f"the model {stats.get('pred_exact', 0)}, rail terms "
                  f"within the range of an unsteady window "
                  f"{stats.get('pred_range', 0)}, different "
                  f"{stats.get('pred_fail', 0)}, read but not decided "
                  f"{stats.get('pred_undecided', 0)} "
                  f"({stats.get('pred_near_change', 0)} predictor runs at a "
                  f"fault or ceiling change); {stats.get('pred_updates', 0)} "
                  f"predictor updates, the latest "
                  f"{stats.get('pred_latest', 0)} cycles after its commit")
            print(f"check_control: {path.name}: grant exact "
                  f"{stats.get('pkg_exact', 0)}, within the range of an "
                  f"unsteady window or unknown flags "
                  f"{stats.get('pkg_oneof', 0)}, undecided "
                  f"{stats.get('pkg_unknown', 0)}; rail budgets exact "
                  f"{stats.get('rail_exact', 0)}, within a range "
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
                if stats.get("pred_exact", 0) + \
                        stats.get("pred_range", 0) < 10:
                    print(f"check_control: FAIL {path.name}: fewer than 10 "
                          "periods with predictor terms compared with the "
                          "model")
                    failed = True
    print("check_control: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
