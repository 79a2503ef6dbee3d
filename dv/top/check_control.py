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

# Share of the package cap that a held window's estimate is reported
# against; the bound is the allocator chapter's (cm.price_bound)
PRICE_MATCH_PERCENT = 2.0

# The chapter's bound holds under a steady load. Skip a held window in which
# some core's activity per clock is this far from that of the window its
# allocation was priced on, because a load step came between them.
LOAD_STEP_PERCENT = 5.0

COMMIT_DELAY = {"large": 152, "small": 48}

# Log lines of what the capping loop and the predictor work on
CONTROL_LINES = ("estbank", "estlevel", "seqstate", "latch", "flags", "used",
                 "margins", "capres")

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
POL_COUNT = 0xB40
POL_HYBRID = 0xB44
POL_CLASS = 0xB80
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

POLICY_NAMES = ("equal", "priority", "power", "gradient", "demand",
                "hybrid")

RESET_VALUES = {
    CTRL: 0, CAP_PKG_LIMIT: 0x3FFFFFFF, CAP_THERM_LIMIT: 0x3FF,
    CAP_PKG_GAIN: 0, CAP_RAIL_GAIN: 0, CAP_THERM_GAIN: 0,
    CAP_PKG_MAX: 0x3FFFFFFF, CAP_RAIL_MAX: 0x3FFFFFFF,
    CAP_CORE_MAX: 0xFFFFFF, ALLOC_WAKE: 0, ALLOC_MIN: 0,
    THERM_TRIP: 0x3FF, THERM_CRIT: 0x3FF, THERM_HOT: 0,
    SEQ_VREG_TIMEOUT: 0x1000, SEQ_CLK_TIMEOUT: 0x1000, POL_COUNT: 1,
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
        self.banks = {}
        self.latches = {}
        self.flags = {}
        self.used = {}
        self.results = {}
        self.est_levels = {}
        self.seq_states = []
        self.seq_faults = []
        self.margins = {}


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
        self.unparsed = []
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
                elif kind in CONTROL_LINES:
                    try:
                        self._parse_control(segment, kind, words)
                    except (ValueError, IndexError):
                        self.unparsed.append(line.strip())
                elif kind == "window":
                    window = {"index": int(words[1]),
                              "close": int(words[3]),
                              "bank": int(words[5]),
                              "vsum": [0] * self.num_rails,
                              "v2sum": [0] * self.num_rails,
                              "steady": True,
                              "force_vsum": [None] * self.num_rails,
                              "force_v2sum": [None] * self.num_rails,
                              "powered": [0] * self.num_cores,
                              "fsum": [0] * self.num_cores,
                              "wsum": None,
                              "temp": [0] * self.num_cores,
                              "counts": [[0] * self.num_events
                                         for _ in range(self.num_cores)]}
                    segment.windows.append(window)
                elif kind == "rail" and window is not None:
                    rail = int(words[1])
                    window["vsum"][rail] = int(words[3])
                    window["v2sum"][rail] = int(words[5])
                    window["steady"] &= words[7] == "1"
                elif kind == "vforce" and window is not None:
                    rail = int(words[1])
                    window["force_vsum"][rail] = int(words[3])
                    window["force_v2sum"][rail] = int(words[5])
                elif kind == "core" and window is not None:
                    core = int(words[1])
                    window["powered"][core] = int(words[3])
                    window["temp"][core] = int(words[5])
                    window["counts"][core] = [int(w) for w in words[7:]]
                elif kind == "fsum" and window is not None:
                    window["fsum"] = [int(w) for w in words[1:]]
                elif kind == "wsum" and window is not None:
                    window["wsum"] = [int(w) for w in words[1:]]

    def _parse_control(self, segment, kind, words):
        """Parse a line of what the capping loop and predictor work on."""
        cycle = int(words[1])
        if kind == "estbank":
            segment.banks[cycle] = bank_fields(words)
        elif kind == "estlevel":
            segment.est_levels[cycle] = [int(w) for w in words[2:]]
        elif kind == "seqstate":
            segment.seq_states.append(seq_fields(words, self.num_cores))
            segment.seq_faults.append((cycle, int(words[-2], 16),
                                       int(words[-1], 16)))
        elif kind == "latch":
            segment.latches[cycle] = bank_fields(words)
        elif kind == "flags":
            segment.flags[cycle] = flag_fields(words, self.num_cores,
                                               self.num_rails)
        elif kind == "used":
            split = words.index("trim")
            segment.used[cycle] = (int(words[3]),
                                   [int(w) for w in words[5:split]],
                                   int(words[split + 1]))
        elif kind == "margins":
            segment.margins[cycle] = [int(w) for w in words[2:]]
        elif kind == "capres":
            split = words.index("core")
            segment.results[cycle] = (int(words[3]),
                                      [int(w) for w in words[5:split]],
                                      [int(w) for w in words[split + 1:]])

    def est_bank(self, tag):
        """Estimator bank of a logged tag."""
        data = self.banks[tag]
        return em.Bank(coef=data["coef"], level_freq=data["freq"],
                       leak_grid=data["leak"], ret_frac=data["ret"])


def bank_fields(words):
    """(package power, rail currents, rail reciprocals) of a logged bank."""
    split = words.index("recip")
    return (int(words[3]), [int(w) for w in words[5:split]],
            [int(w) for w in words[split + 1:]])


def seq_fields(words, num_cores):
    """(cycle, priced level of every core) of a logged sequencer state: the
    committed level, or the ceiling of a core with a fault on it or its
    rail."""
    committed = [int(w) for w in words[3:3 + num_cores]]
    ceiling = [int(w) for w in words[4 + num_cores:4 + 2 * num_cores]]
    core_fault = int(words[-2], 16)
    rail_fault = int(words[-1], 16)
    levels = [ceiling[c] if core_fault >> c & 1 or
              rail_fault >> (c // cm.CORES_PER_RAIL) & 1 else committed[c]
              for c in range(num_cores)]
    return int(words[1]), levels


def flag_fields(words, num_cores, num_rails):
    """Allocator flags of a logged start, keyed as in the model."""
    def bits(text, count):
        value = int(text, 16)
        return [bool(value >> i & 1) for i in range(count)]
    priced = [int(w, 16) for w in words[12:13 + num_rails + num_cores]]
    return {
        "pkg_priced": priced[0],
        "rail_priced": priced[1:1 + num_rails],
        "thermal_priced": priced[1 + num_rails:],
        "pkg_saturated": words[3] == "1",
        "pkg_floored": words[4] == "1",
        "rail_saturated": bits(words[6], num_rails),
        "rail_floored": bits(words[7], num_rails),
        "thermal_saturated": bits(words[9], num_cores),
        "thermal_floored": bits(words[10], num_cores),
        "pkg_moves_used": words[-4] == "moves" and words[-3] == "1",
        "rail_moves_used": bits(words[-2], num_rails),
        "thermal_moves_used": bits(words[-1], num_cores),
    }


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
    """Integrator and flags of one PI controller, run on exact inputs."""

    def __init__(self):
        self.state = None

    def start(self, top):
        self.state = cm.PiScope(integrator=top)

    def step(self, error, saturated, floored, kp, ki, top, kind,
             priced, moves=False, setpoint=None):
        """Run one period; return the output, or None without a state."""
        if self.state is None or error is None:
            self.state = None
            return None
        return cm.pi_step(self.state, error, kp, ki, top, kind,
                          saturated, floored, priced, moves, setpoint)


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
        self.price_faults = []
        self.predicted = {}
        self.force_estimates = {}
        self.seq_cycles = [c for c, _ in segment.seq_states]
        self.level_cache = {}
        self.target_steps = []
        self.alloc_results = []
        self.priced_windows = {}
        self.price_diffs = []
        self.stats = {"alloc": 0, "alloc_values": 0, "levels": 0,
                      "budgets": 0, "est_levels": 0, "alloc_skipped": 0,
                      "bank_steady": 0, "bank_vforce": 0, "bank_latched": 0,
                      "pkg_power_reads": 0, "levels_logged": 0,
                      "flags_model": 0, "flags_logged": 0,
                      "pred_exact": 0, "pred_fail": 0, "pred_undecided": 0,
                      "pred_near_change": 0, "pred_read": 0,
                      "pred_logged_levels": 0,
                      "periods": 0, "result_grant": 0, "result_rail": 0,
                      "result_therm": 0, "result_fail": 0,
                      "pkg_exact": 0, "rail_exact": 0, "therm_exact": 0,
                      "read_fail": 0, "scope_unknown": 0,
                      "periods_unmodelled": 0, "trim_hybrid": 0,
                      "banks": 0, "alloc_levels_logged": 0,
                      "price_held": 0, "price_compared": 0,
                      "price_undecided": 0, "price_over": 0,
                      "price_over_cap": 0, "price_load_step": 0,
                      "fault_spans": 0,
                      **{f"alloc_policy{p}": 0 for p in range(6)}}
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
        jobs = cm.allocator_jobs(self.cores, self.rails)
        self.timeline = cm.allocator_timeline(
            seg.start, self.end, self.commits, [p["V"] for p in self.valid],
            jobs)
        self.publishes = self.timeline.publishes
        self.target_valid = {valid: target for valid, (_, target)
                             in self.timeline.allocs.items()}
        self.works = {}
        self.latched = {}
        self.banks = {}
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
                               temp=window["temp"], fsum=window["fsum"],
                               wsum=window["wsum"])
            self.estimates[w] = em.estimate_fixed(
                inputs, self.log.est_bank(window["bank"]))
        return self.estimates[w]

    def force_estimate(self, w):
        """Estimate of window w on the logged sums of the sequencer's
        voltage in force, or None where they were not logged."""
        window = self.committed[w]
        if None in window["force_vsum"] or None in window["force_v2sum"]:
            return None
        if w not in self.force_estimates:
            inputs = em.Window(counts=window["counts"],
                               powered=window["powered"],
                               vsum=window["force_vsum"],
                               v2sum=window["force_v2sum"],
                               temp=window["temp"])
            self.force_estimates[w] = em.estimate_fixed(
                inputs, self.log.est_bank(window["bank"]))
        return self.force_estimates[w]

    def bank_values(self, w):
        """(package power, rail currents, reciprocals) of the bank in force
        after commit w as logged, all zero before the first commit."""
        if w < 0:
            return 0, [0] * self.rails, [0] * self.rails
        return self.seg.banks.get(self.commits[w])

    def check_banks(self):
        """Compare every committed bank and PKG_POWER read with the model.

        Every bank is compared with the estimate on the sequencer's voltage
        in force, and a bank of a steady window also with the estimate on
        the testbench's own voltage.
        """
        for w, commit in enumerate(self.commits):
            window = self.committed[w]
            label = f"window {window['index']}"
            logged = self.seg.banks.get(commit)
            if logged is None:
                self.fail(f"{label}: no committed bank logged in cycle "
                          f"{commit}")
                continue
            models = [("the sequencer's voltage", self.force_estimate(w))]
            if window["steady"]:
                models.append(("the testbench's voltage", self.estimate(w)))
            for source, model in models:
                if model is None:
                    self.fail(f"{label}: no voltage-in-force sums logged")
                    continue
                expected = (int(model["pkg_power"]),
                            [int(v) for v in model["rail_current"]],
                            [int(v) for v in model["rail_recip"]])
                for name, seen, value in zip(
                        ("package power", "rail currents", "reciprocals"),
                        logged, expected):
                    if seen != value:
                        self.fail(f"{label}: committed {name} {seen}, "
                                  f"model on {source} {value}")
            self.stats["bank_steady" if window["steady"]
                       else "bank_vforce"] += 1

            # Window levels against the device trace where it is sure
            levels = self.seg.est_levels.get(commit)
            trace, unsure = self.window_levels(w)
            if levels is None:
                self.fail(f"{label}: no window levels logged")
            elif unsure:
                self.stats["levels_logged"] += 1
            elif levels != trace:
                self.fail(f"{label}: window levels {levels}, device trace "
                          f"{trace}")
        for w, reads in sorted(self.pkg_reads.items()):
            bank = self.bank_values(w)
            for value in sorted(reads):
                self.stats["pkg_power_reads"] += 1
                if bank is not None and value != bank[0]:
                    self.fail(f"PKG_POWER read {value} while the bank in "
                              f"force holds {bank[0]}")

    def check_faults(self):
        """Compare the core and rail faults that the sequencer logged with
        the model's, from the timeouts, stray acknowledges and clears of the
        device trace, in every cycle in which either of them changes."""
        if not self.seg.seq_faults:
            self.fail(f"segment from cycle {self.seg.start}: no sequencer "
                      f"state logged")
            return
        logged = self.seg.seq_faults
        cycles = [c for c, _, _ in logged]
        points = {c for c in cycles + self.opstate.changes
                  if cycles[0] <= c < self.end}
        wrong = 0
        for cycle in sorted(points):
            _, core_mask, rail_mask = logged[bisect.bisect_right(cycles,
                                                                 cycle) - 1]
            model_core = sum(1 << c for c in range(self.cores)
                             if self.opstate.fault("core", c, cycle))
            model_rail = sum(1 << r for r in range(self.rails)
                             if self.opstate.fault("rail", r, cycle))
            self.stats["fault_spans"] += 1
            if (core_mask, rail_mask) != (model_core, model_rail):
                wrong += 1
                if wrong <= 4:
                    self.fail(f"cycle {cycle}: core faults {core_mask:x} and "
                              f"rail faults {rail_mask:x} logged, model "
                              f"{model_core:x} and {model_rail:x}")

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
            level_freq=bank["freq"], leak_grid=bank["leak"], op_vmin=op_vmin,
            wake_activity=self.regs.at(ALLOC_WAKE, commit) & 0xFFFFFF,
            min_activity=self.regs.at(ALLOC_MIN, commit) & 0xFFFFFF,
            sw_floor=floor, sw_ceiling=ceiling)

    def fail(self, text):
        self.faults.append(text)

    def run(self):
        """Run the model over every period of the segment."""
        package = ScopeChain()
        rails = [ScopeChain() for _ in range(self.rails)]
        therms = [ScopeChain() for _ in range(self.cores)]
        flags = cm.empty_flags(self.cores, self.rails)
        known_flags = True
        number = 0
        self.target_steps = []
        self.alloc_results = []
        for period in self.periods:
            start = period["T"]
            if start >= self.fault_from:
                self.stats["periods_unmodelled"] = sum(
                    p["T"] >= self.fault_from for p in self.valid)
                break
            if not self.target_steps:
                # The first enable loads the initial level into every target
                init_level = self.regs.at(CTRL, start) >> 8 & 0xF
                self.target_steps.append((period["rise"] + 1,
                                          [init_level] * self.cores))
            if not period["valid"]:
                continue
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
            result = self.allocation(period, grant, rail_budget, thermal,
                                     number)
            number += 1
            when = self.target_valid.get(period["V"])
            if when is not None:
                self.target_steps.append(
                    (when + 1, result["level"] if result else None))
                self.alloc_results.append(
                    (when, result, self.priced_windows.get(period["V"])))
            if result is None:
                known_flags = False
            else:
                flags = result
                known_flags = True
        return self.faults

    def capping(self, period, package, rails, therms, model_flags,
                known_flags, seen):
        """Run every scope of one period on what the loop latched at its
        start, compare the results logged and read; return the values the
        allocator sees (None where unknown)."""
        start = period["T"]
        regs = self.regs
        pkg_limit = regs.at(CAP_PKG_LIMIT, start) & 0x3FFFFFFF
        therm_limit = regs.at(CAP_THERM_LIMIT, start) & 0x3FF
        gains = [regs.at(addr, start) for addr in
                 (CAP_PKG_GAIN, CAP_RAIL_GAIN, CAP_THERM_GAIN)]
        pkg_max = regs.at(CAP_PKG_MAX, start) & 0x3FFFFFFF
        rail_max = regs.at(CAP_RAIL_MAX, start) & 0x3FFFFFFF
        core_max = regs.at(CAP_CORE_MAX, start) & 0xFFFFFF
        self.stats["periods"] += 1

        # Latched inputs, each checked on its own
        inputs = self.latched_inputs(period, model_flags, known_flags)
        if inputs is None:
            for chain in [package] + rails + therms:
                chain.state = None
            return None, [None] * self.rails, [None] * self.cores
        pkg_power, rail_current, deltas, flags, trim = inputs

        rail_moves = flags["rail_moves_used"]
        core_moves = flags["thermal_moves_used"]

        # Package scope
        error = (pkg_limit - trim) - (pkg_power + deltas[0])
        grant = package.step(
            error, flags["pkg_saturated"], flags["pkg_floored"],
            gains[0] & 0xFFFF, gains[0] >> 16, pkg_max, cm.SCOPE_PACKAGE,
            flags["pkg_priced"], flags["pkg_moves_used"], pkg_limit - trim)

        # Rail scopes
        rail_budget = []
        for r in range(self.rails):
            limit = regs.at(CAP_RAIL_LIMIT + 4 * r, start) & 0x7FFFFFF
            rail_budget.append(rails[r].step(
                limit - (rail_current[r] + deltas[1][r]),
                flags["rail_saturated"][r], flags["rail_floored"][r],
                gains[1] & 0xFFFF, gains[1] >> 16, rail_max, cm.SCOPE_RAIL,
                flags["rail_priced"][r], rail_moves[r]))

        # Thermal scopes on the filtered temperatures
        temps = self.seg.temps.get(start)
        thermal = []
        for c in range(self.cores):
            error = None if temps is None else therm_limit - temps[c]
            thermal.append(therms[c].step(
                error, flags["thermal_saturated"][c],
                flags["thermal_floored"][c], gains[2] & 0xFFFF,
                gains[2] >> 16, core_max, cm.SCOPE_CORE,
                flags["thermal_priced"][c], core_moves[c]))

        self.compare_results(period, grant, rail_budget, thermal, seen)
        logged = self.seg.results.get(period["V"])
        if logged is not None:
            return logged
        return grant, rail_budget, thermal

    def latched_inputs(self, period, model_flags, known_flags):
        """Bank, predictor terms and allocator flags that the loop latched
        at the start of a period, after a check of each against the model.
        Returns (package power, rail currents, deltas, flags) or None."""
        start, valid = period["T"], period["V"]
        latch = self.seg.latches.get(start)
        used = self.seg.used.get(valid)
        flags = self.seg.flags.get(start)
        missing = [name for name, value in (("latched bank", latch),
                                            ("predictor terms", used),
                                            ("allocator flags", flags))
                   if value is None]
        if missing:
            self.fail(f"period at {start}: no {' or '.join(missing)} logged")
            return None

        # The bank in force at the start, as committed
        bank = self.bank_values(self.in_force(start))
        if latch != bank:
            self.fail(f"period at {start}: latched bank {latch}, committed "
                      f"bank in force {bank}")
        self.stats["bank_latched"] += 1

        deltas = self.period_deltas(period, used)
        trim = self.period_trim(period, used[2])

        # Flags of the previous allocation, where the model decided it
        if known_flags:
            self.stats["flags_model"] += 1
            for key, value in sorted(flags.items()):
                if value != model_flags[key]:
                    self.fail(f"period at {start}: allocator flags {key} "
                              f"{value}, model {model_flags[key]}")
        else:
            self.stats["flags_logged"] += 1
        return latch[0], latch[1], deltas, flags, trim

    def period_trim(self, period, trim):
        """Check the hybrid trim of a period, as logged, against the model
        on the smallest rail margins of the period before; return it."""
        start = period["T"]
        policy = self.regs.at(CTRL, start) >> 4 & 0x7
        expected = 0
        if policy == cm.POLICY_HYBRID and not period["first"]:
            margins = self.seg.margins.get(start)
            if margins is None:
                self.fail(f"period at {start}: no rail margins logged")
                return trim
            word = self.regs.at(POL_HYBRID, start)
            expected = cm.hybrid_trim(
                self.regs.at(CAP_PKG_LIMIT, start) & 0x3FFFFFFF,
                word & 0xFFFF, margins, cm.signed_guard(word >> 16))
            self.stats["trim_hybrid"] += 1
        if trim != expected:
            self.fail(f"period at {start}: hybrid trim {trim}, model "
                      f"{expected}")
        return trim

    def compare_results(self, period, grant, rail_budget, thermal, seen):
        """Compare the logged capping result and every value read with the
        model's outputs."""
        start = period["T"]
        expected = {("grant", 0): grant}
        expected.update({("rail", r): v for r, v in enumerate(rail_budget)})
        expected.update({("therm", c): v for c, v in enumerate(thermal)})
        if None in expected.values():
            self.stats["scope_unknown"] += 1
            self.fail(f"period at {start}: capping results not decided")
            return
        logged = self.seg.results.get(period["V"])
        if logged is None:
            self.fail(f"period at {start}: no capping result logged")
        else:
            values = {("grant", 0): logged[0]}
            values.update({("rail", r): v for r, v in enumerate(logged[1])})
            values.update({("therm", c): v for c, v in enumerate(logged[2])})
            wrong = [key for key in expected if values.get(key) !=
                     expected[key]]
            for kind, index in wrong[:4]:
                self.fail(f"period at {start}: {kind} {index} result "
                          f"{values.get((kind, index))}, model "
                          f"{expected[(kind, index)]}")
            self.stats["result_fail"] += len(wrong)
            self.stats["result_grant"] += 1
            self.stats["result_rail"] += self.rails
            self.stats["result_therm"] += self.cores
        for (kind, index), value in sorted(seen.items()):
            if value != expected[(kind, index)]:
                self.stats["read_fail"] += 1
                self.fail(f"period at {start}: {kind} {index} read {value}, "
                          f"model {expected[(kind, index)]}")
            else:
                self.stats[("pkg" if kind == "grant" else kind)
                           + "_exact"] += 1

    # Predictor terms

    def period_deltas(self, period, used):
        """Check the predictor terms that a period latched, as logged,
        against the model's prediction and every CAP_*_DELTA read of the
        period; return them as (package term, rail terms)."""
        start = period["T"]
        keys = [("pkg", 0)] + [("rail", r) for r in range(self.rails)]
        logged = dict(zip(keys, [used[0]] + list(used[1])))
        read = self.delta_reads.get(start, {})
        for (kind, index), value in sorted(read.items()):
            if value != logged[(kind, index)]:
                self.fail(f"period at {start}: {kind} {index} predictor term "
                          f"read {value}, latched {logged[(kind, index)]}")
        if read:
            self.stats["pred_read"] += 1
        model = self.model_deltas(period)
        if model is None:
            self.stats["pred_undecided"] += 1
            return used[:2]
        model, logged_levels = model
        if logged_levels:
            self.stats["pred_logged_levels"] += 1
        expected = dict(zip(keys, [model[0]] + list(model[1])))
        wrong = [key for key in keys if logged[key] != expected[key]]
        for kind, index in wrong:
            name = "package" if kind == "pkg" else f"rail {index}"
            self.fail(f"period at {start}: {name} predictor term latched "
                      f"{logged[(kind, index)]}, model "
                      f"{expected[(kind, index)]}")
        self.stats["pred_fail" if wrong else "pred_exact"] += 1
        return used[:2]

    def model_deltas(self, period):
        """Terms the capping loop latches at a period start by the model:
        the last predictor update by then, or 0 before the first update
        since the loop was enabled. Returns ((package term, rail terms),
        whether levels logged by the block were used) or None."""
        start = period["T"]
        index = bisect.bisect_right(self.publish_cycles, start) - 1
        if index < 0 or self.publish_cycles[index] < period["rise"]:
            return (0, [0] * self.rails), False
        if index not in self.predicted:
            self.predicted[index] = self.predict(*self.publishes[index])
        return self.predicted[index]

    def predict(self, cycle, run):
        """Deltas of the predictor run that started in cycle ``run``, and
        whether levels logged by the block were used.

        Every rail is priced at the committed levels of the run's first
        cycle, and its highest committed level is taken from that same set.
        Window levels come from the device trace and committed levels from
        the model's targets. Where the trace is unsure at the window close,
        or a target is not decided or a fault or ceiling changes near the
        run, the levels that the block logged are priced instead.
        """
        w = self.in_force(run - 1)
        if w < 0 or cycle >= self.end:
            return None
        valids = [p["V"] for p in self.valid]
        latched = bisect.bisect_left(valids, run) - 1
        if latched < 0:
            temps = [0] * self.cores
        else:
            temps = self.seg.temps.get(valids[latched])
        estimate = self.force_estimate(w)
        if temps is None or estimate is None:
            return None

        # Window levels
        logged = False
        levels, unsure = self.window_levels(w)
        if unsure:
            levels = self.seg.est_levels.get(self.commits[w])
            logged = True
            if levels is None:
                return None

        # Committed levels of the first cycle, from the model where it decides them
        committed, from_log = self.run_levels(run)
        if committed is None:
            return None
        logged |= from_log
        rail_level = [max(committed[r * cm.CORES_PER_RAIL:
                                    (r + 1) * cm.CORES_PER_RAIL])
                      for r in range(self.rails)]

        cfg = self.alloc_config(w, self.commits[w])
        gated = [p < em.WINDOW_CYCLES for p in self.committed[w]["powered"]]
        activity = cm.activity_per_clock(cfg, self.estimate(w)["activity"],
                                         self.estimate(w)["act_unit"], gated)
        recip = [int(v) for v in estimate["rail_recip"]]
        favg = [int(v) for v in self.estimate(w)["favg"]]
        deltas = cm.predict(cfg, activity, temps, levels, favg, committed,
                            recip, self.rails, rail_level,
                            [int(v) for v in estimate["rail_scale"]],
                            [int(v) for v in estimate["rail_vavg"]])
        return deltas, logged

    def run_levels(self, run):
        """(committed levels, whether logged by the block) that a predictor
        run takes in its first cycle, or (None, True) where neither the
        model nor the log gives them."""
        near = self.opstate.changed_near(run, 4, 1)
        if near:
            self.stats["pred_near_change"] += 1
        model = None if near else self.priced_levels(run)
        seen = self.logged_levels(run)
        if model is not None and seen is not None and model != seen:
            self.fail(f"cycle {run}: committed levels {seen}, model {model}")
        if model is None:
            return seen, True
        return model, False

    def logged_levels(self, cycle):
        """Priced level of every core in a cycle as the block logged it, or
        None before the first sequencer state logged."""
        index = bisect.bisect_right(self.seq_cycles, cycle) - 1
        return self.seg.seq_states[index][1] if index >= 0 else None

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

    # Allocator inputs

    def commit_work(self, index):
        """Tables, a[c], wk[c], pw and pwp that the commit work of commit
        ``index`` leaves, or None where its window levels or voltage sums
        were not logged. Window levels the device trace is unsure of are
        taken as the block logged them."""
        if index in self.works:
            return self.works[index]
        work = None
        levels, unsure = self.window_levels(index)
        if unsure:
            levels = self.seg.est_levels.get(self.commits[index])
        power = self.window_power(index)
        previous = [0] * self.cores if index == 0 else \
            self.window_power(index - 1)
        if levels is not None and power is not None and previous is not None:
            cfg = self.alloc_config(index, self.commits[index])
            gated = [p < em.WINDOW_CYCLES
                     for p in self.committed[index]["powered"]]
            terms, wake = cm.commit_terms(
                cfg, [int(v) for v in self.estimate(index)["activity"]],
                self.estimate(index)["act_unit"], gated)
            work = {"cfg": cfg, "a": terms, "wake": wake, "pw": power,
                    "pwp": previous, "logged": unsure}
        self.works[index] = work
        return work

    def window_power(self, index):
        """Power of every core in committed window ``index``, as the block
        computes it on the sequencer's voltage in force."""
        estimate = self.force_estimate(index)
        if estimate is None:
            return None
        return [int(v) for v in estimate["power"]]

    def latched_at(self, valid):
        """Temperatures, caps, sequencer state and limits that the
        allocation of a capping result latches, or None where the
        temperatures or the thermal caps are not known."""
        if valid in self.latched:
            return self.latched[valid]
        result = None
        temps = self.seg.temps.get(valid)
        caps = self.thermal_caps(valid)
        if temps is not None and caps is not None:
            floor, ceiling = sw_limits(self.regs, valid, self.cores)
            cfg = cm.AllocConfig([], [], [], 0, 0, floor, ceiling)
            caps = (caps, [cm.TOP_LEVEL] * self.cores,
                    [cm.TOP_LEVEL] * self.cores)
            opstate = self.opstate.at(valid)
            opstate["committed"] = self.demand_levels(valid)
            if opstate["committed"] is None:
                self.latched[valid] = None
                return None
            result = {"temp": temps, "caps": caps, "opstate": opstate,
                      "limits": cm.core_limits(cfg, caps, opstate,
                                               self.cores)}
        self.latched[valid] = result
        return result

    def latched_before(self, cycle):
        """What the last capping result before a cycle latched: (temps,
        limits), all zero before the first, or None where not known."""
        valids = [p["V"] for p in self.valid]
        index = bisect.bisect_left(valids, cycle) - 1
        if index < 0:
            return [0] * self.cores, cm.zero_limits(self.cores)
        latched = self.latched_at(valids[index])
        if latched is None:
            return None
        return latched["temp"], latched["limits"]

    def demand_levels(self, cycle):
        """Committed levels that a demand pass takes in its first cycle,
        from the model's targets where it decides them, else as logged."""
        model = self.priced_levels(cycle)
        seen = self.logged_levels(cycle)
        if model is not None and seen is not None and model != seen:
            self.fail(f"cycle {cycle}: committed levels {seen}, model "
                      f"{model}")
        return seen if model is None else model

    def demand_bank(self, index):
        """Bank written by demand run ``index`` of the allocator's
        timeline, the reset bank for None, or None where its inputs are
        not known."""
        if index is None:
            return cm.empty_bank(self.cores)
        if index in self.banks:
            return self.banks[index]
        bank = None
        run = self.timeline.demands[index][0]
        prep = self.timeline.prep_before(run)
        work = None if prep is None else self.commit_work(prep)
        before = self.latched_before(run)
        levels = self.demand_levels(run)
        if work is not None and before is not None and levels is not None:
            opstate = {"committed": levels, "ceiling": levels,
                       "core_fault": [False] * self.cores,
                       "rail_fault": [False] * self.rails}
            classes = [self.regs.at(POL_CLASS + 4 * (c // 8), run)
                       >> (4 * (c % 8)) & 0xF for c in range(self.cores)]
            entries = cm.demand_pass(work["cfg"], work["a"], before[0],
                                     before[1], opstate, work["pw"],
                                     work["pwp"], classes)
            bank = cm.demand_scan(entries)
            self.stats["banks"] += 1
        self.banks[index] = bank
        return bank

    def allocation(self, period, grant, rail_budget, thermal, number):
        """Allocate with the model and compare every value read.

        The allocation takes a[c] from the last commit work that ended
        before it started, and the demand bank in force in the cycle of its
        capping result, both from the allocator's timeline; ``number``
        counts the allocations since reset, for the rotation.
        """
        valid = period["V"]
        seen = self.allocs.get(period["T"], {})
        unsure = []
        start = self.timeline.allocs.get(valid, (None, None))[0]
        prep = None if start is None else self.timeline.prep_before(start)
        work = None if prep is None else self.commit_work(prep)
        self.priced_windows[valid] = prep
        if start is None:
            unsure.append("no allocation in the allocator's timeline")
        elif prep is not None and work is None:
            unsure.append("window levels or voltage sums not logged")
        latched = self.latched_at(valid)
        if latched is None:
            unsure.append("no temperatures logged, or a trip limit with no "
                          "filtered temperatures logged")
        if grant is None or None in rail_budget or None in thermal:
            unsure.append("capping results neither read nor decided")
        limits = [SEQ_SW_LIMIT + 4 * i for i in range(self.cores // 4)]
        if self.regs.changed_near(limits, valid, 3, 2):
            unsure.append("a limit write at the capping result")
        if self.opstate.changed_near(valid, 3, 1):
            unsure.append("a fault or ceiling change at the capping result")
        bank = self.demand_bank(self.timeline.swap_before(valid))
        if bank is None:
            unsure.append("the demand bank in force not decided")
        if unsure:
            if seen:
                self.stats["alloc_skipped"] += 1
            return None
        policy = self.regs.at(CTRL, valid) >> 4 & 0x7
        count = self.regs.at(POL_COUNT, valid) & 0x3F
        if work is None:
            floor, ceiling = sw_limits(self.regs, valid, self.cores)
            cfg = cm.AllocConfig([], [], [], 0, 0, floor, ceiling)
            terms, wake = [0] * self.cores, [False] * self.cores
        else:
            cfg = self.alloc_config(prep, valid)
            terms, wake = work["a"], work["wake"]
        rot = cm.rotation(number, self.cores)
        result = cm.allocate(cfg, terms, latched["temp"], latched["caps"],
                             latched["opstate"], grant, rail_budget, thermal,
                             rot, bank=bank, policy=policy, count=count,
                             wake=wake, committed=work is not None)
        if seen:
            self.stats["alloc"] += 1
            self.stats[f"alloc_policy{policy}"] += 1
            if work is not None and work["logged"]:
                self.stats["alloc_levels_logged"] += 1
        for (kind, core), value in sorted(seen.items()):
            model = result[kind][core]
            self.stats["alloc_values"] += 1
            if kind == "level":
                self.stats["levels"] += 1
            elif kind == "budget":
                self.stats["budgets"] += 1
            if model != value:
                self.fail(f"allocation at {valid}: core {core} {kind} read "
                          f"{value}, model {model} (grant {grant}, policy "
                          f"{policy}, rot {rot})")
        return result

    def check_prices(self):
        """Compare the estimate of every window that held one allocation's
        levels, on rails at those levels' table voltage, with the price of
        that allocation. The allocation is the last one whose targets came
        before the window opened. The check starts with the first write of
        CTRL while the loop runs (the policy's selection after the
        sequencer's initialization), and takes allocations from three
        windows after it, whose activity comes from windows after the
        initialization."""
        arm = None
        running = False
        for cycle, addr, data, strobes in sorted(self.seg.writes):
            if addr != CTRL or not strobes & 1:
                continue
            if running and data & 1:
                arm = cycle
                break
            running = bool(data & 1)
        if arm is None:
            return
        for w, commit in enumerate(self.commits):
            window = self.committed[w]
            close = window["close"]
            first = close - em.WINDOW_CYCLES + 1
            if commit >= self.fault_from or not window["steady"] or \
                    first < arm + 3 * em.WINDOW_CYCLES or \
                    min(window["powered"]) < em.WINDOW_CYCLES:
                continue
            levels, unsure = self.window_levels(w)
            moved = any(first - 3 <= cycle <= close + 1
                        for steps in self.level_steps for cycle, _ in steps)
            if unsure or moved:
                continue
            op_vmin = [self.regs.at(OP_POINT + 4 * level, first) >> 8 & 0xFF
                       for level in range(cm.NUM_LEVELS)]
            members = cm.rail_members(self.cores)
            table = all(window["vsum"][r] == em.WINDOW_CYCLES * op_vmin[
                max(levels[c] for c in cores)] * cm.VRAIL_PER_VCODE
                for r, cores in enumerate(members))
            if not table:
                continue
            index = bisect.bisect_left([when for when, _, _ in
                                        self.alloc_results], first) - 1
            if index < 0:
                continue
            when, result, priced = self.alloc_results[index]
            if result is None:
                self.stats["price_undecided"] += 1
                continue
            if result["level"] != levels:
                continue
            logged = self.seg.banks.get(commit)
            if logged is None:
                continue
            if self.load_step(priced, w):
                self.stats["price_load_step"] += 1
                continue
            self.stats["price_held"] += 1
            cap = self.regs.at(CAP_PKG_LIMIT, close) & 0x3FFFFFFF
            difference = abs(logged[0] - result["pkg_priced"])
            percent = 100.0 * difference / max(cap, 1)
            self.price_diffs.append((percent, difference, close))
            self.stats["price_compared"] += 1
            if percent > PRICE_MATCH_PERCENT:
                self.stats["price_over_cap"] += 1

            # Judge the window by the chapter's bound on the priced sum
            bound = cm.price_bound(self.alloc_config(w, commit), levels,
                                   result["pkg_priced"])
            if difference > bound:
                self.stats["price_over"] += 1
                self.price_faults.append(
                    f"window {window['index']}: estimate "
                    f"{logged[0] / 65536:.3f} W, price of its levels "
                    f"{result['pkg_priced'] / 65536:.3f} W (targets in cycle "
                    f"{when}), difference {difference / 65536:.3f} W against "
                    f"a bound of {bound / 65536:.3f} W, {percent:.2f} % of "
                    f"the {cap / 65536:.2f} W cap")

    def load_step(self, priced, w):
        """Whether a core's activity per clock moved by more than
        LOAD_STEP_PERCENT between committed windows priced and w."""
        before = None if priced is None else self.commit_work(priced)
        after = self.commit_work(w)
        if before is None or after is None:
            return False
        return any(abs(now - then) * 100.0 > LOAD_STEP_PERCENT * max(then, 1)
                   for now, then in zip(after["a"], before["a"]))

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
    if log.unparsed:
        faults.append(f"{len(log.unparsed)} log lines not parsed, the first "
                      f"{log.unparsed[0][:60]!r}")

    # Fail a window logged without its powered-cycle frequency sum, which
    # the predictor's window term needs
    unsummed = sum(1 for segment in log.segments for window in segment.windows
                   if window["wsum"] is None)
    if unsummed:
        faults.append(f"{unsummed} windows logged without a wsum line")
    totals = {}
    price_faults = []
    worst = []
    for segment in log.segments:
        if not segment.windows and not segment.reads:
            continue
        checker = Checker(log, segment)
        checker.check_est_levels()
        checker.check_faults()
        checker.check_banks()
        faults += checker.run()
        checker.check_prices()
        price_faults += checker.price_faults
        worst += checker.price_diffs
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
    totals["price_worst"] = max(worst, default=None)
    totals["price_faults"] = price_faults
    return totals, len(log.events), faults


def main():
    """Check the logs of the named tests."""
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="+", help="test names, as logged")
    parser.add_argument("--compare", nargs="*", default=[],
                        help="tests that must compare allocations and "
                             "capping results with the model")
    parser.add_argument("--pricing", nargs="*", default=[],
                        help="tests whose held windows must match the price "
                             "of their allocation")
    parser.add_argument("--prices-only", action="store_true",
                        help="judge only the held windows' prices")
    args = parser.parse_args()

    build_dir = os.environ.get("MSK_BUILD_DIR")
    if not build_dir:
        print("check_control: FAIL MSK_BUILD_DIR is not set")
        return 1
    failed = False
    for test in args.tests:
        paths = sorted((Path(build_dir) / "top").glob(f"{test}_*.log"))
        if not paths:
            print(f"check_control: FAIL no log of test {test}")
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
                  f"{stats.get('est_levels', 0)} window levels, "
                  f"sequencer faults compared in "
                  f"{stats.get('fault_spans', 0)} spans")
            policies = ", ".join(
                f"{name} {stats.get(f'alloc_policy{p}', 0)}"
                for p, name in enumerate(POLICY_NAMES))
            print(f"check_control: {path.name}: allocations compared by "
                  f"policy: {policies}; "
                  f"{stats.get('alloc_levels_logged', 0)} of them on window "
                  f"levels as logged; {stats.get('banks', 0)} demand banks "
                  f"modelled")
            print(f"check_control: {path.name}: committed banks compared "
                  f"with the model {stats.get('bank_steady', 0)} in steady "
                  f"windows and {stats.get('bank_vforce', 0)} on the "
                  f"sequencer's voltage in force alone, window levels taken "
                  f"as logged in {stats.get('levels_logged', 0)} where the "
                  f"device trace is unsure; banks latched at "
                  f"{stats.get('bank_latched', 0)} period starts and "
                  f"{stats.get('pkg_power_reads', 0)} PKG_POWER reads "
                  f"compared with the bank in force")
            print(f"check_control: {path.name}: predictor terms equal to "
                  f"the model {stats.get('pred_exact', 0)}, different "
                  f"{stats.get('pred_fail', 0)}, priced on levels logged by "
                  f"the block {stats.get('pred_logged_levels', 0)} of these, "
                  f"not decided by the model "
                  f"{stats.get('pred_undecided', 0)} "
                  f"({stats.get('pred_near_change', 0)} predictor runs at a "
                  f"fault or ceiling change), read in "
                  f"{stats.get('pred_read', 0)} periods; "
                  f"{stats.get('pred_updates', 0)} predictor updates, the "
                  f"latest {stats.get('pred_latest', 0)} cycles after its "
                  f"commit")
            print(f"check_control: {path.name}: "
                  f"{stats.get('periods', 0)} periods "
                  f"({stats.get('periods_unmodelled', 0)} more not "
                  f"modelled), capping results logged and compared with the "
                  f"model: {stats.get('result_grant', 0)} grants, "
                  f"{stats.get('result_rail', 0)} rail budgets, "
                  f"{stats.get('result_therm', 0)} thermal budgets, "
                  f"{stats.get('result_fail', 0)} different; reads equal to "
                  f"the model: {stats.get('pkg_exact', 0)} grants, "
                  f"{stats.get('rail_exact', 0)} rail budgets, "
                  f"{stats.get('therm_exact', 0)} thermal budgets, "
                  f"{stats.get('read_fail', 0)} different; allocator flags "
                  f"equal to the model's in {stats.get('flags_model', 0)} "
                  f"periods, taken as logged in "
                  f"{stats.get('flags_logged', 0)}; hybrid trims "
                  f"{stats.get('trim_hybrid', 0)}; {len(faults)} faults")
            worst = stats.get("price_worst")
            worst_text = "none" if worst is None else \
                f"{worst[1] / 65536:.3f} W ({worst[0]:.2f} % of the cap, " \
                f"window closing in cycle {worst[2]})"
            print(f"check_control: {path.name}: windows that held their "
                  f"allocation's levels {stats.get('price_held', 0)}, "
                  f"estimate against the allocation's price: worst "
                  f"difference {worst_text}, "
                  f"{stats.get('price_over_cap', 0)} above "
                  f"{PRICE_MATCH_PERCENT} % of the cap, "
                  f"{stats.get('price_over', 0)} above the allocator "
                  f"chapter's bound (2 % of the price and per-core codes), "
                  f"{stats.get('price_undecided', 0)} allocations not "
                  f"decided by the model, "
                  f"{stats.get('price_load_step', 0)} left out after a load "
                  f"step")
            if args.prices_only:
                faults = []
            if count == 0:
                faults.append("no device events logged")
            if test in args.pricing:
                faults += stats.get("price_faults", [])
                if stats.get("price_compared", 0) == 0:
                    faults.append("no window held an allocation's levels")

            # Print one marked line per fault, up to 20 a log
            for text in faults[:20]:
                print(f"check_control: FAIL {path.name}: {text}")
            if len(faults) > 20:
                print(f"check_control: FAIL {path.name}: {len(faults) - 20} "
                      f"more faults not printed")
            if faults:
                failed = True
            if test in args.compare and not args.prices_only:
                compared = stats.get("pkg_exact", 0)
                if stats.get("alloc", 0) < 10 or compared < 10:
                    print(f"check_control: FAIL {path.name}: fewer than 10 "
                          "allocations or grants compared with the model")
                    failed = True
                if stats.get("pred_exact", 0) < 10:
                    print(f"check_control: FAIL {path.name}: fewer than 10 "
                          "periods with predictor terms compared with the "
                          "model")
                    failed = True
    print("check_control: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
