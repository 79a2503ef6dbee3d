#!/usr/bin/env python3
"""Budget allocator unit cases."""

import copy
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))
from dv.model import msk_control_model as cm  # noqa: E402
from dv.model import msk_est_model as em  # noqa: E402

BUILDS = {"large": (64, 8), "small": (16, 2)}
PER_RAIL = cm.CORES_PER_RAIL
LEVELS = cm.NUM_LEVELS
POWER_MAX = (1 << 24) - 1
WATT = 1 << 16
LATENCY_LIMIT = 200
POLICY_NAMES = ["equal", "priority", "power", "gradient", "demand", "hybrid"]
SPEND_PERCENT = 99

# Event kinds, as the testbench reads them
LOAD, COMMIT, GRANT, POLICY, CLASS, BUDGET, POWER, SET_CONFIG, SET_LEVELS = range(9)

LOAD_FIELDS = [
    ("wake_activity", 0), ("min_activity", 0), ("freq", LEVELS),
    ("grid", cm.LEAK_POINTS ** 2), ("vmin", LEVELS),
    ("sw_floor", "C"), ("sw_ceiling", "C"), ("activity", "C"),
    ("level", "C"), ("gated", "C"), ("act_unit", "C"), ("favg", "C"),
    ("power", "C"),
    ("rail_recip", "R"), ("rail_scale", "R"), ("rail_vavg", "R"),
    ("temp", "C"), ("thermal_cap", "C"), ("droop_cap", "C"),
    ("idle_cap", "C"), ("committed", "C"), ("ceiling", "C"),
    ("core_fault", "C"), ("rail_fault", "R"), ("policy", 0),
    ("pol_count", 0), ("pol_class", "C"), ("grant", 0),
    ("rail_budget", "R"), ("thermal_budget", "C"),
]

# Fields of a configuration write and of a change of the committed levels
CONFIG_FIELDS = ["wake_activity", "min_activity", "freq", "grid", "vmin"]
LEVEL_FIELDS = ["committed", "ceiling", "core_fault", "rail_fault"]


def unit_of(values):
    """act_unit of every core, as the estimator gives it for a window spent
    at the core's level."""
    if "act_unit" in values:
        return [int(v) for v in values["act_unit"]]
    freq = [values["freq"][lvl] for lvl in values["level"]]
    return [int(v) for v in em.act_unit_steady(values["activity"], freq)]


def favg_of(values):
    """Favg of every core, its level's frequency unless the window changed
    level."""
    if "favg" in values:
        return [int(v) for v in values["favg"]]
    return [values["freq"][lvl] for lvl in values["level"]]


def rail_window_of(values):
    """Scale and average voltage of every rail over the window, those of the
    rail's highest level unless the window slewed."""
    if "rail_scale" in values:
        return ([int(v) for v in values["rail_scale"]],
                [int(v) for v in values["rail_vavg"]])
    pricer = cm.Pricer(config_of(values))
    scale, vavg = [], []
    for members in cm.rail_members(len(values["level"])):
        top = max(values["level"][c] for c in members)
        scale.append(pricer.scale[top])
        vavg.append(pricer.volts[top])
    return scale, vavg


def slewed(values, fractions):
    """Rail scale and average voltage of a window that spent the given
    fraction (of 256) of its cycles at the committed rail level before
    moving to the window's rail level."""
    pricer = cm.Pricer(config_of(values))
    scale, vavg = [], []
    for members, part in zip(cm.rail_members(len(values["level"])),
                             fractions):
        top = max(values["level"][c] for c in members)
        start = max(values["committed"][c] for c in members)
        scale.append((pricer.scale[top] * (256 - part)
                      + pricer.scale[start] * part) >> 8)
        vavg.append((pricer.volts[top] * (256 - part)
                     + pricer.volts[start] * part) >> 8)
    return scale, vavg


def base_inputs(rng, cores, rails):
    """Inputs of an ordinary case: busy cores at level 8, ample limits."""
    freq = [int(round((1.0 + 0.9 * lvl) * 4096)) for lvl in range(LEVELS)]
    activity = [int(x) for x in rng.integers(60000, 140000, cores)]
    return {
        "wake_activity": 15000,
        "min_activity": 2000,
        "freq": freq,
        "grid": [int(round(0.05 * (1 + 0.3 * k) * (1 + 0.15 * m) * 4096))
                 for k in range(cm.LEAK_POINTS)
                 for m in range(cm.LEAK_POINTS)],
        "vmin": [110 + 6 * lvl for lvl in range(LEVELS)],
        "sw_floor": [2] * cores,
        "sw_ceiling": [15] * cores,
        "activity": activity,
        "level": [8] * cores,
        "gated": [0] * cores,
        "power": [a * 8 for a in activity],
        "rail_recip": [int(41943040000 // (158 * 200))] * rails,
        "temp": [int(x) for x in rng.integers(300, 520, cores)],
        "thermal_cap": [15] * cores,
        "droop_cap": [15] * cores,
        "idle_cap": [15] * cores,
        "committed": [8] * cores,
        "ceiling": [8] * cores,
        "core_fault": [0] * cores,
        "rail_fault": [0] * rails,
        "policy": cm.POLICY_EQUAL,
        "pol_count": 4,
        "pol_class": [0] * cores,
        "grant": int(2.0 * cores * WATT),
        "rail_budget": [int(2.6 * PER_RAIL * WATT)] * rails,
        "thermal_budget": [int(3.5 * WATT)] * cores,
    }


def random_inputs(rng, cores, rails):
    """Inputs drawn over their whole ranges."""
    inputs = base_inputs(rng, cores, rails)
    activity = [int(x) for x in rng.integers(0, 250000, cores)]
    inputs.update(
        activity=activity,
        level=[int(x) for x in rng.integers(0, 16, cores)],
        gated=[int(x) for x in (rng.random(cores) < 0.15)],
        power=[int(x) for x in rng.integers(0, 1 << 21, cores)],
        grant=int(rng.uniform(0.3, 3.0) * cores * WATT),
        rail_budget=[int(rng.uniform(0.3, 3.5) * PER_RAIL * WATT)
                     for _ in range(rails)],
        thermal_budget=[int(x) for x in rng.integers(20000, 300000, cores)],
        thermal_cap=[int(x) for x in rng.integers(0, 16, cores)],
        droop_cap=[int(x) if rng.random() < 0.2 else 15
                   for x in rng.integers(0, 16, cores)],
        sw_floor=[int(x) for x in rng.integers(0, 6, cores)],
        sw_ceiling=[int(x) if rng.random() < 0.3 else 15
                    for x in rng.integers(4, 16, cores)],
        committed=[int(x) for x in rng.integers(0, 16, cores)],
        ceiling=[int(x) for x in rng.integers(0, 16, cores)],
        core_fault=[int(x) for x in (rng.random(cores) < 0.05)],
        rail_fault=[int(x) for x in (rng.random(rails) < 0.1)],
        temp=[int(x) for x in rng.integers(0, 1024, cores)],
        rail_recip=[int(x) for x in rng.integers(800000, 1900000, rails)],
        policy=int(rng.integers(0, 6)),
        pol_count=int(rng.integers(0, 64)),
        pol_class=[int(x) for x in rng.integers(0, 4, cores)],
    )

    # Set Favg halfway between the window and committed levels
    inputs["favg"] = [(inputs["freq"][w] + inputs["freq"][c]) // 2
                      for w, c in zip(inputs["level"], inputs["committed"])]

    # Slew half of the windows from the committed rail levels
    if rng.random() < 0.5:
        inputs["rail_scale"], inputs["rail_vavg"] = slewed(
            inputs, [int(x) for x in rng.integers(1, 256, rails)])
    return inputs


class Script:
    """Events of one test, at cycles counted from the first event."""

    def __init__(self, name, cores, rails, jobs):
        self.name = name
        self.cores = cores
        self.rails = rails
        self.jobs = jobs
        self.now = 0
        self.events = []
        self.labels = {}
        self.needs = {}
        self.dropped = set()

        # Cycles after a commit, allocator idle, until its bank is in force
        probe = cm.allocator_timeline(0, 4000, [0], [], jobs)
        self.prep = probe.preps[0]
        self.publish = probe.publishes[0]
        self.demand = probe.demands[0]
        self.settle = self.demand[2] + 8
        self.latency = None

    def wait(self, cycles):
        self.now += cycles

    def add(self, kind, payload=None):
        self.events.append((self.now, kind, payload))

    def load(self, inputs):
        self.add(LOAD, copy.deepcopy(inputs))

    def commit(self):
        self.add(COMMIT)

    def grant(self, label, needs=(), dropped=False):
        self.labels[self.now] = label
        self.needs[self.now] = set(needs)
        if dropped:
            self.dropped.add(self.now)
        self.add(GRANT)

    def policy(self, policy, count):
        self.add(POLICY, (policy, count))

    def classes(self, classes):
        self.add(CLASS, list(classes))

    def budget(self, grant, rail_budget, thermal_budget):
        self.add(BUDGET, (grant, list(rail_budget), list(thermal_budget)))

    def power(self, power):
        self.add(POWER, list(power))

    def config(self, values):
        self.add(SET_CONFIG, {name: copy.deepcopy(values[name])
                          for name in CONFIG_FIELDS})

    def levels(self, values):
        self.add(SET_LEVELS, {name: list(values[name]) for name in LEVEL_FIELDS})

    def allocation_gap(self):
        """Cycles from a capping result until the allocator is idle."""
        return self.jobs.alloc + 12

    def settled(self, label, inputs, needs=(), power=None):
        """Two commits and two capping results, so that the second
        allocation uses a bank priced with its own limits."""
        self.load(inputs)
        self.wait(2)
        self.commit()
        self.wait(self.settle)
        self.grant(label + "/first")
        self.wait(self.allocation_gap())
        if power is not None:
            self.power(power)
            self.wait(2)
        self.commit()
        self.wait(self.settle)
        self.grant(label, needs)
        self.wait(self.allocation_gap())


# Model of the unit over a whole test


def config_of(inputs):
    return cm.AllocConfig(
        level_freq=inputs["freq"], leak_grid=inputs["grid"], op_vmin=inputs["vmin"],
        wake_activity=inputs["wake_activity"],
        min_activity=inputs["min_activity"],
        sw_floor=inputs["sw_floor"], sw_ceiling=inputs["sw_ceiling"])


def caps_of(inputs):
    return (inputs["thermal_cap"], inputs["droop_cap"], inputs["idle_cap"])


def opstate_of(inputs):
    return {key: inputs[key] for key in ("committed", "ceiling", "core_fault",
                                         "rail_fault")}


def branches(result, bank, inputs, policy, count, cores, cfg, terms, rot=0):
    """Tags naming the branches an allocation took in the model, with
    ``cfg`` and ``terms`` the tables and activity terms it priced with."""
    tags = set()
    remainder = inputs["grant"] - sum(result["floor_price"])
    count = min(count, cores)
    if result["trim"] is not None:
        tags.add("trim")
    if any(result["fill_accepted"]):
        tags.add("fill")
    if result["pkg_floored"]:
        tags.add("pkg_floored")
    if any(result["rail_floored"]):
        tags.add("rail_floored")
    if any(result["thermal_floored"]):
        tags.add("thermal_floored")
    if cm.LIMIT_FLOOR in result["reason"]:
        tags.add("limit_floor")

    # A core priced above its own budget by a lift that the rail paid for
    if not (result["pkg_floored"] or any(result["rail_floored"])
            or any(result["thermal_floored"])) and any(
                result["price"][c] > result["core_budget"][c]
                for c in range(cores)):
        tags.add("lift_paid")

    # A thermally floored core left at its floor on a lifted rail
    limits = cm.core_limits(config_of(inputs), caps_of(inputs),
                            opstate_of(inputs), cores)
    for r in range(cores // PER_RAIL):
        members = range(r * PER_RAIL, (r + 1) * PER_RAIL)
        hot = [c for c in members if result["thermal_floored"][c]]
        if hot and all(result["level"][c] == limits.floor[c] for c in hot) \
                and max(result["level"][c] for c in members) \
                > limits.rail_floor[r]:
            tags.add("hot_rail_lifted")

    # A trim lift of a rail that holds a thermally floored core
    if result["trim"] is not None:
        r = result["trim"] // PER_RAIL
        if any(result["thermal_floored"][r * PER_RAIL:(r + 1) * PER_RAIL]):
            tags.add("trim_hot_rail")

            # The floored core leads the rail order at the voltage before
            # the lift, so only its thermal budget keeps it from paying
            first = cm.rail_order(r, cores, rot)[0]
            members = range(r * PER_RAIL, (r + 1) * PER_RAIL)
            if result["thermal_floored"][first] and result["level"][first] \
                    == max(result["level"][c] for c in members) - 1:
                tags.add("trim_hot_first")

    # Budgets below their floor prices, which the unspent grant must not count
    budgets = result["core_budget"]
    floors = result["floor_price"]
    shift = (cores // PER_RAIL).bit_length() - 1
    if not result["pkg_floored"]:
        at_budget = max(inputs["grant"] - sum(budgets), 0) >> shift
        at_floor = max(inputs["grant"] - sum(max(b, f) for b, f
                                             in zip(budgets, floors)), 0) >> shift
        if at_budget > at_floor:
            tags.add("floor_slack")

    # Spending, saturation and raised ceilings
    if sum(result["price"]) * 100 >= inputs["grant"] * SPEND_PERCENT:
        tags.add("spent")
    tags.add("pkg_saturated" if result["pkg_saturated"]
             else "not_saturated")
    if all(result["rail_saturated"]):
        tags.add("rail_saturated")
    if any(limits.active[c] and result["level"][c] < limits.ceiling[c]
           and inputs["gated"][c] for c in range(cores)):
        tags.add("gated_below_ceiling")
    if all(limits.active[c] and result["level"][c] < limits.ceiling[c]
           and inputs["activity"][c] < inputs["min_activity"]
           and not inputs["gated"][c] for c in range(cores)):
        tags.add("light_below_ceiling")
    if any(limits.active[c] and limits.ceiling[c] > bank["ceiling"][c]
           and result["level"][c] > bank["ceiling"][c]
           for c in range(cores)):
        tags.add("risen_raised")
    if policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT):
        if policy == cm.POLICY_POWER:
            ranks = bank["power_rank"]
            keys = bank["power_key"]
        else:
            ranks = bank["gradient_rank"]
            keys = bank["gradient_key"]
        held = bank["hold_total"]
        tags.add("band" if result["band"] else "outside_band")
        if held <= remainder:
            tags.add("raise")
            if any(bank["can_raise"][c] and ranks[c] < count
                   and keys[c] <= remainder - held
                   and bank["raise"][c] > bank["hold"][c]
                   for c in range(cores)):
                tags.add("band_stops_raise" if result["band"] else "raised")
        else:
            ranked = set(cut_order(bank, cores, count,
                                   policy == cm.POLICY_GRADIENT))
            cut = {c for c, taken in enumerate(
                cm.cut_cores(policy, count, bank, remainder)) if taken}
            saved = sum(bank["saving"][c] for c in cut)
            tags.add("cut" if held - saved <= remainder else "fallback")

            # Name a cut that stops inside the ranked cores and one that
            # needs every ranked core
            if held - saved <= remainder and cut:
                if cut < ranked:
                    tags.add("partial_cut")
                elif cut == ranked and len(ranked) > 1:
                    tags.add("all_cut")
        present = [min(max(inputs["committed"][c], limits.floor[c]),
                       limits.ceiling[c]) for c in range(cores)]
        if any(result["level"][c] < present[c] for c in range(cores)):
            tags.add("held_lowered")
        if result["level"] == present:
            tags.add("levels_held")
    tags.add("moves_used" if result["pkg_moves_used"] else "not_moves_used")

    # Name the fill raises refused by a rail or by the package
    eligible = result["fill_eligible"]
    rail_ok = result["fill_rail_ok"]
    accepted = result["fill_accepted"]
    if any(e and not ok for e, ok in zip(eligible, rail_ok)):
        tags.add("rail_refused")
    if any(ok and not taken for ok, taken in zip(rail_ok, accepted)):
        tags.add("package_refused")
    elif any(rail_ok):
        tags.add("fill_took_all")

    # Name the rail and thermal moves flags of Power and Gradient
    if policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT):
        for scope in ("rail", "thermal"):
            flags = result[scope + "_moves_used"]
            if any(flags):
                tags.add(scope + "_moves_used")
            if not all(flags):
                tags.add(scope + "_moves_refused")

        # Name a rail that let the package take every raise of its cores in
        # the fill round while its budget bound one of them
        reason = result["reason"]
        for r in range(cores // PER_RAIL):
            members = range(r * PER_RAIL, (r + 1) * PER_RAIL)
            raised = [c for c in members if eligible[c]]
            if raised and all(accepted[c] for c in raised) and any(
                    reason[c] == cm.LIMIT_RAIL for c in members):
                tags.add("rail_moves_bound")

        # Name a core whose thermal budget let its fill raise through and
        # bound its budget
        pricer = cm.Pricer(cfg)
        for c in range(cores):
            k = result["rail_voltage"][c // PER_RAIL]
            up = min(result["searched"][c] + 1, cm.TOP_LEVEL)
            price = pricer.price(terms[c], inputs["temp"][c], up, max(up, k))
            if reason[c] == cm.LIMIT_THERMAL and \
                    price <= inputs["thermal_budget"][c]:
                tags.add("thermal_moves_bound")

    # Mark used-up moves below the ceilings
    if result["pkg_moves_used"] and any(
            limits.active[c] and result["level"][c] < limits.ceiling[c]
            for c in range(cores)):
        tags.add("moves_below_ceiling")
    if not any(result["rail_saturated"]):
        tags.add("rails_unsaturated")

    if policy == cm.POLICY_DEMAND:
        tags.add("r_below_h" if remainder < bank["demand_total"]
                 else "r_at_h")
    if policy == cm.POLICY_PRIORITY:
        cls = bank["class_id"]
        active = [inputs["sw_ceiling"][c] > 0 and result["share"][c] >= 0
                  for c in range(cores)]
        waiting = [cls[c] for c in range(cores)
                   if bank["priority_key"][c] > remainder]
        if waiting:
            first = min(waiting)
            if any(cls[c] < first for c in range(cores) if active[c]) and \
                    any(cls[c] > first for c in range(cores) if active[c]):
                tags.add("classes")
    return tags


def plan(inputs, cores, previous_power=None):
    """Bank and floor price sum the model gives a settled case."""
    cfg = config_of(inputs)
    terms, _ = cm.commit_terms(cfg, inputs["activity"], unit_of(inputs),
                               inputs["gated"])
    limits = cm.core_limits(cfg, caps_of(inputs), opstate_of(inputs), cores)
    if previous_power is None:
        previous_power = inputs["power"]
    entries = cm.demand_pass(cfg, terms, inputs["temp"], limits,
                             opstate_of(inputs), inputs["power"],
                             previous_power, inputs["pol_class"])
    pricer = cm.Pricer(cfg)
    floor_sum = sum(pricer.price(terms[c], inputs["temp"][c],
                                 limits.floor[c],
                                 limits.rail_floor[c // PER_RAIL])
                    for c in range(cores))
    return cm.demand_scan(entries), floor_sum


def floor_prices(inputs, cores):
    """Every core's floor price at its rail's floor voltage."""
    cfg = config_of(inputs)
    terms, _ = cm.commit_terms(cfg, inputs["activity"], unit_of(inputs),
                               inputs["gated"])
    limits = cm.core_limits(cfg, caps_of(inputs), opstate_of(inputs), cores)
    pricer = cm.Pricer(cfg)
    return [pricer.price(terms[c], inputs["temp"][c], limits.floor[c],
                         limits.rail_floor[c // PER_RAIL])
            for c in range(cores)]


def fill_raise(inputs, cores, rot, power=None):
    """Raised price of every core in the fill round of a settled case's
    checked allocation, with ``power`` the window powers of its second
    commit."""
    if power is None:
        bank, _ = plan(inputs, cores)
    else:
        bank, _ = plan(dict(inputs, power=power), cores, inputs["power"])
    cfg = config_of(inputs)
    terms, wake = cm.commit_terms(cfg, inputs["activity"], unit_of(inputs),
                                  inputs["gated"])
    result = cm.allocate(
        cfg, terms, inputs["temp"], caps_of(inputs), opstate_of(inputs),
        inputs["grant"], inputs["rail_budget"], inputs["thermal_budget"],
        rot, bank=bank, policy=inputs["policy"], count=inputs["pol_count"],
        wake=wake)
    pricer = cm.Pricer(cfg)
    raised = []
    for c in range(cores):
        k = result["rail_voltage"][c // PER_RAIL]
        up = min(result["searched"][c] + 1, cm.TOP_LEVEL)
        raised.append(pricer.price(terms[c], inputs["temp"][c], up,
                                   max(up, k)))
    return raised


def cut_order(bank, cores, count, gradient=False):
    """Cores that a cut of ``count`` ranks, from the top of the cut order
    down, which is the order in which the cut takes them."""
    ranks = bank["gradient_cut_rank" if gradient else "power_cut_rank"]
    ranked = [c for c in range(cores)
              if bank["can_cut"][c] and ranks[c] >= cores - min(count, cores)]
    return sorted(ranked, key=lambda c: -ranks[c])


def simulate(script):
    """Run the model over a script; return targets, predictor updates,
    the end cycle and the allocations' terms."""
    cores, rails = script.cores, script.rails
    events = sorted(script.events, key=lambda e: e[0])
    finish = events[-1][0] + 3 * script.settle + 2 * script.jobs.alloc + 64

    # Inputs in force in every cycle with an event
    snapshots = []
    inputs = None
    for when, kind, payload in events:
        if kind == LOAD:
            inputs = copy.deepcopy(payload)
        elif inputs is None:
            raise ValueError(f"{script.name}: event before the first load")
        elif kind == POLICY:
            inputs["policy"], inputs["pol_count"] = payload
        elif kind == CLASS:
            inputs["pol_class"] = list(payload)
        elif kind == BUDGET:
            (inputs["grant"], inputs["rail_budget"],
             inputs["thermal_budget"]) = payload
        elif kind == POWER:
            inputs["power"] = list(payload)
        elif kind in (SET_CONFIG, SET_LEVELS):
            inputs.update(copy.deepcopy(payload))
        if snapshots and snapshots[-1][0] == when:
            snapshots[-1] = (when, copy.deepcopy(inputs))
        else:
            snapshots.append((when, copy.deepcopy(inputs)))

    def at(cycle):
        found = None
        for when, values in snapshots:
            if when > cycle:
                break
            found = values
        return found

    commits = [when for when, kind, _ in events if kind == COMMIT]
    valids = [when for when, kind, _ in events if kind == GRANT]
    timeline = cm.allocator_timeline(0, finish, commits, valids, script.jobs)
    if len(timeline.preps) != len(commits):
        raise ValueError(f"{script.name}: two commits met in one commit work")
    unserved = {valid for valid in valids if valid not in timeline.allocs}
    if unserved != script.dropped:
        wrong = sorted(unserved ^ script.dropped)
        raise ValueError(f"{script.name}: capping results {wrong} served "
                         f"against the script's plan")
    valids = [valid for valid in valids if valid in timeline.allocs]

    # Inputs stay put while a job reads them
    runs = [(first - 2, last) for first, last in timeline.preps]
    runs += [(first - 2, cycle) for cycle, first in timeline.publishes]
    runs += [(first - 2, scan) for first, scan, _ in timeline.demands]
    for when, kind, _ in events:
        if kind in (LOAD, POWER) and any(a <= when <= b for a, b in runs):
            raise ValueError(f"{script.name}: inputs change in cycle {when} "
                             f"while a job reads them")

    # Commit work: tables, activity terms and window powers
    commit_terms = []
    power = [0] * cores
    for index, _ in enumerate(timeline.preps):
        values = at(commits[index])
        cfg = config_of(values)
        terms, wake = cm.commit_terms(cfg, values["activity"],
                                      unit_of(values), values["gated"])
        previous, power = power, list(values["power"])
        commit_terms.append({"cfg": cfg, "a": terms, "wake": wake,
                             "pw": power, "pwp": previous, "inputs": values})

    # Values latched at every capping result
    latched = {}
    for valid in valids:
        values = at(valid)
        latched[valid] = {
            "inputs": values,
            "limits": cm.core_limits(config_of(values), caps_of(values),
                                     opstate_of(values), cores),
            "temp": list(values["temp"]),
        }

    def latched_before(cycle):
        earlier = [v for v in valids if v < cycle]
        if not earlier:
            return [0] * cores, cm.zero_limits(cores)
        last = latched[earlier[-1]]
        return last["temp"], last["limits"]

    # Banks of the demand runs that swapped in
    banks = []
    for run_start, _, swap in timeline.demands:
        prep = timeline.prep_before(run_start)
        work = commit_terms[prep]
        temp, limits = latched_before(run_start)
        values = at(run_start)
        entries = cm.demand_pass(work["cfg"], work["a"], temp, limits,
                                 opstate_of(values), work["pw"], work["pwp"],
                                 values["pol_class"])
        banks.append(cm.demand_scan(entries))

    # Allocations in order
    targets = []
    for number, valid in enumerate(valids):
        start, target = timeline.allocs[valid]
        values = latched[valid]["inputs"]
        prep = timeline.prep_before(start)
        swap = timeline.swap_before(valid)
        bank = banks[swap] if swap is not None else cm.empty_bank(cores)
        policy = values["policy"]
        count = values["pol_count"]
        if prep is None:
            cfg = config_of(values)
            terms, wake = [0] * cores, [False] * cores
        else:
            work = commit_terms[prep]
            cfg = config_of(values)
            cfg.level_freq = work["cfg"].level_freq
            cfg.leak_grid = work["cfg"].leak_grid
            cfg.op_vmin = work["cfg"].op_vmin
            terms, wake = work["a"], work["wake"]
        result = cm.allocate(
            cfg, terms, values["temp"], caps_of(values), opstate_of(values),
            values["grant"], values["rail_budget"], values["thermal_budget"],
            cm.rotation(number, cores), bank=bank, policy=policy, count=count,
            wake=wake, committed=prep is not None)
        tags = (branches(result, bank, values, policy, count, cores, cfg,
                         terms, cm.rotation(number, cores))
                if prep is not None else {"before_commit"})

        # The bank in force matters where the next or last bank changes it
        if prep is not None:
            others = []
            if swap is not None and swap + 1 < len(banks):
                others.append(banks[swap + 1])
            if swap is not None:
                others.append(banks[swap - 1] if swap > 0
                              else cm.empty_bank(cores))
            elif banks:
                others.append(banks[0])
            for other in others:
                alternative = cm.allocate(
                    cfg, terms, values["temp"], caps_of(values),
                    opstate_of(values), values["grant"],
                    values["rail_budget"], values["thermal_budget"],
                    cm.rotation(number, cores), bank=other, policy=policy, count=count,
                    wake=wake)
                if (alternative["level"], alternative["budget"]) != (
                        result["level"], result["budget"]):
                    tags.add("bank_matters")
        # The rotation matters where leaving out the allocations before
        # the first commit changes the result
        early = sum(1 for item in targets if "before_commit" in item["tags"])
        if prep is not None and "rotation_matters" in script.needs[valid]:
            alternative = cm.allocate(
                cfg, terms, values["temp"], caps_of(values),
                opstate_of(values), values["grant"], values["rail_budget"],
                values["thermal_budget"], cm.rotation(number - early, cores), bank=bank,
                policy=policy, count=count, wake=wake)
            if (alternative["level"], alternative["budget"]) != (
                    result["level"], result["budget"]):
                tags.add("rotation_matters")

        # The cut's stop matters where a cut of every ranked core, which
        # cut keys of 0 give, changes the result
        if prep is not None and "cut_stops" in script.needs[valid]:
            whole = dict(bank, power_cut_key=[0] * cores,
                         gradient_cut_key=[0] * cores)
            alternative = cm.allocate(
                cfg, terms, values["temp"], caps_of(values),
                opstate_of(values), values["grant"], values["rail_budget"],
                values["thermal_budget"], cm.rotation(number, cores),
                bank=whole, policy=policy, count=count, wake=wake)
            if (alternative["level"], alternative["budget"],
                    alternative["reason"]) != (result["level"],
                                               result["budget"],
                                               result["reason"]):
                tags.add("cut_stops")
        if targets and (targets[-1]["result"]["level"],
                        targets[-1]["result"]["budget"]) != (
                            result["level"], result["budget"]):
            tags.add("changed")
        targets.append({
            "index": number, "label": script.labels[valid],
            "policy": policy, "valid": valid, "cycle": target,
            "latency": target - valid, "result": result, "tags": tags,
            "needs": script.needs[valid], "bank": swap,
            "inputs": values, "limits": latched[valid]["limits"],
        })

    # Predictor updates
    preds = []
    for number, (cycle, run_start) in enumerate(timeline.publishes):
        work = commit_terms[timeline.prep_before(run_start)]
        temp, _ = latched_before(run_start)
        values = at(run_start)
        committed, _ = cm.committed_levels(opstate_of(values), cores)
        window = work["inputs"]
        scale, vavg = rail_window_of(window)
        delta = cm.predict(work["cfg"], work["a"], temp, window["level"],
                           favg_of(window), committed, window["rail_recip"],
                           rails, window_scale=scale, window_vavg=vavg)
        preds.append({"index": number, "cycle": cycle, "delta": delta})
    return targets, preds, finish, timeline


def flatten(value):
    if isinstance(value, (list, tuple)):
        return [int(v) for v in value]
    return [int(value)]


def write_test(script, out_dir, build):
    """Write the stimulus and expected files; return the model's targets."""
    targets, preds, finish, _ = simulate(script)
    stem = os.path.join(out_dir, f"alloc_{build}_{script.name}")
    lines = [f"{len(script.events)} {finish}"]
    for when, kind, payload in script.events:
        words = [when, kind]
        if kind == LOAD:
            for name, _ in LOAD_FIELDS:
                if name == "act_unit":
                    words += unit_of(payload)
                elif name == "favg":
                    words += favg_of(payload)
                elif name == "rail_scale":
                    words += rail_window_of(payload)[0]
                elif name == "rail_vavg":
                    words += rail_window_of(payload)[1]
                else:
                    words += flatten(payload[name])
        elif kind == POLICY:
            words += list(payload)
        elif kind in (CLASS, POWER):
            words += payload
        elif kind == BUDGET:
            words += [payload[0]] + payload[1] + payload[2]
        elif kind == SET_CONFIG:
            for name in CONFIG_FIELDS:
                words += flatten(payload[name])
        elif kind == SET_LEVELS:
            for name in LEVEL_FIELDS:
                words += flatten(payload[name])
        lines.append(" ".join(str(w) for w in words))
    with open(stem + "_stim.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")

    lines = [str(len(targets))]
    for item in targets:
        result = item["result"]
        words = [item["index"], item["label"], item["policy"],
                 item["latency"]]
        for name in ("level", "budget", "reason", "pkg_floored",
                     "rail_floored", "thermal_floored", "pkg_saturated",
                     "rail_saturated", "thermal_saturated",
                     "pkg_moves_used", "rail_moves_used",
                     "thermal_moves_used"):
            words += flatten(result[name])
        lines.append(" ".join(str(w) for w in words))
    with open(stem + "_targets.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")

    lines = [str(len(preds))]
    for item in preds:
        pkg, rail = item["delta"]
        lines.append(" ".join(str(w) for w in
                              [item["index"], item["cycle"], pkg] + rail))
    with open(stem + "_preds.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return targets


# Tests


def directed(build, cores, rails, jobs, seed):
    """Directed cases of every policy, each settled before it is checked."""
    rng = np.random.default_rng(seed)
    script = Script("cases", cores, rails, jobs)

    def case(label, needs=(), power=None, plan_grant=None, **changes):
        inputs = base_inputs(rng, cores, rails)
        inputs.update(changes)
        if plan_grant is not None:
            if power is None:
                bank, floor_sum = plan(inputs, cores)
            else:
                second = dict(inputs, power=power)
                bank, floor_sum = plan(second, cores, inputs["power"])
            inputs["grant"] = int(plan_grant(bank, floor_sum))
        script.settled(label, inputs, needs, power)
        return inputs

    # Equal share: equal load, busy cores among idle ones, granularity
    case("equal_load", activity=[100000] * cores)
    case("unequal_load")
    busy = [8000] * cores
    gated = [1] * cores
    for r in range(rails):
        busy[r * PER_RAIL] = 200000
        gated[r * PER_RAIL] = 0
    case("one_busy_per_rail", activity=busy)
    case("one_busy_per_rail_gated", activity=busy, gated=gated)
    case("all_idle", gated=[1] * cores, activity=[0] * cores)
    granularity = dict(activity=[126000] * cores,
                       grant=int(32.56 / 16 * cores * WATT),
                       rail_budget=[(1 << 30) - 1] * rails,
                       thermal_budget=[POWER_MAX] * cores,
                       temp=[400] * cores)
    case("equal_level8", ("trim",) if build == "small" else (),
         **granularity)
    case("ample_grant", grant=int(20 * cores * WATT),
         rail_budget=[(1 << 30) - 1] * rails,
         thermal_budget=[POWER_MAX] * cores)

    # Floors, ceilings and faults
    case("caps_and_floors",
         thermal_cap=[int(x) for x in rng.integers(3, 16, cores)],
         droop_cap=[int(x) for x in rng.integers(5, 16, cores)],
         idle_cap=[int(x) if x > 8 else 15
                   for x in rng.integers(0, 16, cores)],
         sw_floor=[int(x) for x in rng.integers(0, 9, cores)],
         sw_ceiling=[int(x) for x in rng.integers(6, 16, cores)])
    case("grant_below_floors", ("pkg_floored",),
         grant=int(0.2 * cores * WATT))
    case("rail_below_floors", ("rail_floored",),
         rail_budget=[int(0.5 * WATT)] + [int(2.6 * PER_RAIL * WATT)]
         * (rails - 1))
    thermal = [int(3.5 * WATT)] * cores
    thermal[3] = int(0.1 * WATT)
    case("thermal_below_floor", ("thermal_floored",),
         thermal_budget=thermal)
    fault = [0] * cores
    fault[1] = 1
    ceiling = [8] * cores
    ceiling[1] = 15
    ceiling[cores - 1] = 12
    committed = [6] * cores
    committed[1] = 4
    rail_fault = [0] * rails
    rail_fault[rails - 1] = 1
    case("faults", core_fault=fault, ceiling=ceiling, committed=committed,
         rail_fault=rail_fault)
    rail_fault = [0] * rails
    rail_fault[0] = 1
    case("faulted_rail_power", policy=cm.POLICY_POWER, rail_fault=rail_fault,
         ceiling=[3] * cores)

    # Priority classes
    classes = [c % 3 for c in range(cores)]
    def class_grant(bank, floor_sum):
        served = sum(h for h, cl in zip(bank["demand"], bank["class_id"])
                     if cl == 0)
        partial = sum(h for h, cl in zip(bank["demand"], bank["class_id"])
                      if cl == 1)
        return floor_sum + served + partial // 2

    case("priority_classes", ("classes",), policy=cm.POLICY_PRIORITY,
         pol_class=classes, plan_grant=class_grant)
    case("priority_one_class", policy=cm.POLICY_PRIORITY,
         pol_class=[5] * cores)

    # Power and gradient: raise, cut, fallback, counts
    held = dict(committed=[int(x) for x in rng.integers(4, 11, cores)])
    case("power_raise", ("raised",), policy=cm.POLICY_POWER, pol_count=8,
         grant=int(3.0 * cores * WATT), **held)
    case("power_count0", ("raise",), policy=cm.POLICY_POWER, pol_count=0,
         grant=int(3.0 * cores * WATT), **held)

    # Set the excess of the held prices over the remainder one code above
    # the savings of the first half of the ranked cores, so that the cut
    # stops in the middle of them
    def cut_grant(count, gradient=False):
        def grant(bank, floor_sum):
            order = cut_order(bank, cores, count, gradient)
            half = order[:len(order) // 2]
            excess = sum(bank["saving"][c] for c in half) + 1
            return floor_sum + bank["hold_total"] - excess
        return grant

    # Leave the last ranked core half of its saving to cover, so that the
    # cut needs every ranked core
    def all_cut_grant(count):
        def grant(bank, floor_sum):
            order = cut_order(bank, cores, count)
            saved = sum(bank["saving"][c] for c in order)
            excess = saved - bank["saving"][order[-1]] // 2
            return floor_sum + bank["hold_total"] - excess
        return grant

    def fallback_grant(bank, floor_sum):
        saved = sum(bank["saving"][c] for c in cut_order(bank, cores, 1))
        return floor_sum + bank["hold_total"] - saved - WATT // 4

    case("power_cut", ("cut", "partial_cut", "cut_stops"),
         policy=cm.POLICY_POWER, pol_count=cores // 2,
         plan_grant=cut_grant(cores // 2), committed=[10] * cores)
    case("power_fallback", ("fallback",), policy=cm.POLICY_POWER,
         pol_count=1, plan_grant=fallback_grant, committed=[12] * cores)
    case("power_count_large", ("cut", "all_cut"), policy=cm.POLICY_POWER,
         pol_count=63, plan_grant=all_cut_grant(63), committed=[11] * cores)
    gated = [1 if c % 4 == 0 else 0 for c in range(cores)]
    case("power_gated_cores", ("raised",), policy=cm.POLICY_POWER,
         pol_count=8, gated=gated, grant=int(3.0 * cores * WATT), **held)
    mixed = [5] * cores
    for r in range(rails):
        mixed[r * PER_RAIL + 3] = 12
    case("power_mixed_rail", ("raise",), policy=cm.POLICY_POWER,
         pol_count=0, committed=mixed, grant=int(3.0 * cores * WATT))
    step = [int(x) for x in rng.integers(0, 1 << 20, cores)]
    case("gradient_raise", ("raised",), policy=cm.POLICY_GRADIENT,
         pol_count=6, grant=int(3.0 * cores * WATT), power=step, **held)
    case("gradient_cut", ("cut", "partial_cut", "cut_stops"),
         policy=cm.POLICY_GRADIENT,
         pol_count=cores // 2, plan_grant=cut_grant(cores // 2, True),
         committed=[10] * cores, power=list(reversed(step)))

    # Demand-weighted, with the remainder below and above the demand sum
    case("demand_below", ("r_below_h",), policy=cm.POLICY_DEMAND,
         plan_grant=lambda bank, floor_sum: floor_sum
         + bank["demand_total"] * 2 // 3)
    case("demand_above", ("r_at_h",), policy=cm.POLICY_DEMAND,
         grant=int(20 * cores * WATT), rail_budget=[(1 << 30) - 1] * rails,
         thermal_budget=[POWER_MAX] * cores)

    # Hybrid shares as equal share
    case("hybrid", policy=cm.POLICY_HYBRID)

    # Class-0 cores lift their rails, and the floor cores of class 1 are
    # priced at the lifted voltage, paid for by the rail
    leaders = [0 if c % PER_RAIL == 0 else 1 for c in range(cores)]
    def leader_grant(bank, floor_sum):
        served = sum(h for h, cl in zip(bank["demand"], bank["class_id"])
                     if cl == 0)
        return floor_sum + served
    case("priority_lift", ("lift_paid",), policy=cm.POLICY_PRIORITY,
         pol_class=leaders, sw_floor=[0] * cores,
         thermal_budget=[POWER_MAX] * cores,
         rail_budget=[(1 << 30) - 1] * rails, plan_grant=leader_grant)
    case("floor_true", ("pkg_floored",),
         plan_grant=lambda bank, floor_sum: floor_sum - 1)

    # Power and Gradient at the band's edges, and a rail or thermal budget
    # cut below the held price inside the band
    open_limits = dict(committed=[int(x) for x in rng.integers(4, 11, cores)],
                       thermal_budget=[POWER_MAX] * cores,
                       rail_budget=[(1 << 30) - 1] * rails)
    def band_grant(offset):
        return lambda bank, floor_sum: (floor_sum + bank["hold_total"]
                                        + bank["cheapest_raise"] + offset)
    for policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT):
        name = POLICY_NAMES[policy]
        case(f"band_inside_{name}", ("band", "levels_held"), policy=policy,
             pol_count=8, plan_grant=band_grant(-1), **open_limits)
        case(f"band_edge_{name}", ("outside_band",), policy=policy,
             pol_count=8, plan_grant=band_grant(0), **open_limits)
    banded = base_inputs(rng, cores, rails)
    banded.update(policy=cm.POLICY_POWER, pol_count=8, **open_limits)
    bank, floor_sum = plan(banded, cores)
    banded["grant"] = floor_sum + bank["hold_total"] + bank["cheapest_raise"] - 1
    fp = floor_prices(banded, cores)
    cut_rail = dict(banded, rail_budget=list(banded["rail_budget"]))
    cut_rail["rail_budget"][0] = (sum(fp[:PER_RAIL]) + bank["rail_hold"][0]
                                  - WATT // 2)
    script.settled("band_rail", cut_rail, ("held_lowered",))
    hot = max(range(cores), key=lambda c: bank["hold"][c])
    cut_core = dict(banded, thermal_budget=list(banded["thermal_budget"]))
    cut_core["thermal_budget"][hot] = fp[hot] + bank["hold"][hot] * 7 // 10
    script.settled("band_thermal", cut_core, ("held_lowered",))

    # Cores woken from gating to a wake level take the water level in the
    # first allocation, and a bank priced at the wake level in the next one
    woken = [c % 4 != 0 for c in range(cores)]
    asleep = base_inputs(rng, cores, rails)
    asleep.update(gated=[int(x) for x in woken],
                  idle_cap=[0 if x else 15 for x in woken],
                  sw_floor=[0] * cores, grant=int(1.2 * cores * WATT),
                  thermal_budget=[POWER_MAX] * cores,
                  rail_budget=[(1 << 30) - 1] * rails)
    script.settled("wake_gated", asleep)
    script.load(dict(asleep, idle_cap=[2 if x else 15 for x in woken]))
    script.wait(2)
    script.grant("wake_first")
    script.wait(script.allocation_gap())
    script.commit()
    script.wait(script.settle)
    script.grant("wake_after_gating")
    script.wait(script.allocation_gap())

    # Cores held by a thermal cap, priced at their capped ceiling
    capped = [3 if c < 4 else 15 for c in range(cores)]
    first_four = [0 if c < 4 else 1 for c in range(cores)]
    case("capped_priority", ("spent",), policy=cm.POLICY_PRIORITY,
         pol_class=first_four, thermal_cap=capped)
    case("capped_equal", ("spent",), thermal_cap=capped)

    # Ceilings raised between two allocations take the water level at once
    for policy in (cm.POLICY_EQUAL, cm.POLICY_HYBRID, cm.POLICY_PRIORITY):
        low = base_inputs(rng, cores, rails)
        low.update(policy=policy, pol_class=first_four,
                   sw_ceiling=[6 if c < 4 else 15 for c in range(cores)])
        script.settled(f"ceiling_low_{POLICY_NAMES[policy]}", low)
        script.commit()
        script.wait(script.settle)
        script.load(dict(low, sw_ceiling=[15] * cores))
        script.wait(2)
        script.grant(f"ceiling_raised_{POLICY_NAMES[policy]}",
                     ("risen_raised", "spent")
                     if policy != cm.POLICY_PRIORITY else ("spent",))
        script.wait(script.allocation_gap())

    # Saturation with gated, capped and wake-level cores. A gated core sits
    # at its idle cap of 0.
    case("saturated_all_gated", ("pkg_saturated", "rail_saturated"),
         gated=[1] * cores, activity=[0] * cores, idle_cap=[0] * cores)
    sleeping = [0 if c < 4 else 1 for c in range(cores)]
    case("saturated_capped_and_gated", ("pkg_saturated",), gated=sleeping,
         thermal_cap=capped, idle_cap=[15 if c < 4 else 0
                                       for c in range(cores)])
    case("saturated_wake_level", ("pkg_saturated", "rail_saturated"),
         idle_cap=[4] * cores)

    # Light cores priced at wake activity and held at level 0, far below
    # their ceilings, with a grant just above the floor sum
    case("unsaturated_light_at_floor", ("not_saturated", "light_below_ceiling"),
         activity=[500] * cores, level=[0] * cores, committed=[0] * cores,
         sw_floor=[0] * cores, temp=[400] * cores,
         thermal_budget=[POWER_MAX] * cores,
         rail_budget=[(1 << 30) - 1] * rails,
         plan_grant=lambda bank, floor_sum: floor_sum + 16)
    open_core = list(capped)
    open_core[0] = 15
    case("unsaturated_one_open", ("not_saturated",), gated=sleeping,
         thermal_cap=open_core, thermal_budget=[int(1.0 * WATT)] * cores)

    # Policy changes between allocations and while one is in flight
    inputs = base_inputs(rng, cores, rails)
    inputs.update(pol_class=classes, committed=[9] * cores,
                  grant=int(1.4 * cores * WATT))
    script.settled("policy_equal", inputs)
    for policy in (cm.POLICY_PRIORITY, cm.POLICY_POWER, cm.POLICY_DEMAND,
                   cm.POLICY_GRADIENT, cm.POLICY_HYBRID):
        script.policy(policy, 5)
        script.wait(3)
        script.grant(f"policy_change_{POLICY_NAMES[policy]}")
        script.wait(2)
        script.policy((policy + 1) % 6, 7)
        script.wait(script.allocation_gap())
        script.policy(policy, 5)
        script.grant(f"policy_same_cycle_{POLICY_NAMES[policy]}")
        script.wait(script.allocation_gap())

    # Class change: acts from the first bank priced after it
    script.policy(cm.POLICY_PRIORITY, 4)
    script.classes([(c + 1) % 3 for c in range(cores)])
    script.wait(3)
    script.grant("class_change_old_bank")
    script.wait(script.allocation_gap())
    script.commit()
    script.wait(script.demand[0] + jobs.demand // 2)
    script.classes([c % 2 for c in range(cores)])
    script.wait(script.settle)
    script.grant("class_change_new_bank", ("changed", "bank_matters"))
    script.wait(script.allocation_gap())
    script.commit()
    script.wait(script.settle)
    script.grant("class_change_next_bank", ("changed", "bank_matters"))
    script.wait(script.allocation_gap())

    # Late level change: the even cores ran at level 4 and were raised to 12
    # for the last 32 cycles of the window, then committed back to 4
    inputs = base_inputs(rng, cores, rails)
    freq = inputs["freq"]
    late = [c % 2 == 0 for c in range(cores)]
    fsum = (em.WINDOW_CYCLES - 32) * freq[4] + 32 * freq[12]
    inputs["level"] = [12 if x else 8 for x in late]
    inputs["committed"] = [4 if x else 8 for x in late]
    inputs["favg"] = [fsum // em.WINDOW_CYCLES if x else freq[8] for x in late]
    inputs["act_unit"] = [int(v) for v in em.act_unit_steady(
        inputs["activity"], inputs["favg"])]
    part = ((em.WINDOW_CYCLES - 32) << 8) // em.WINDOW_CYCLES
    inputs["rail_scale"], inputs["rail_vavg"] = slewed(inputs,
                                                       [part] * rails)
    check_late_change(inputs, cores, rails)
    script.settled("late_level_change", inputs)

    # Levels held at 8 while the rails were still slewing down from 11
    inputs = base_inputs(rng, cores, rails)
    held = dict(inputs, committed=[11] * cores)
    inputs["rail_scale"], inputs["rail_vavg"] = slewed(
        held, [64 + 40 * r for r in range(rails)])
    script.settled("rail_slew_held", inputs)

    # Inside the band, a rail whose held sum just fits its remainder while
    # its demands are far above it, with one core held well above the others
    watered = base_inputs(rng, cores, rails)
    uneven = [int(x) for x in rng.integers(4, 8, cores)]
    uneven[0] = 12
    watered.update(policy=cm.POLICY_POWER, pol_count=8, committed=uneven,
                   thermal_budget=[POWER_MAX] * cores,
                   rail_budget=[(1 << 30) - 1] * rails)
    bank, floor_sum = plan(watered, cores)
    watered["grant"] = (floor_sum + bank["hold_total"]
                        + bank["cheapest_raise"] - 1)
    fp = floor_prices(watered, cores)
    watered["rail_budget"][0] = (sum(fp[:PER_RAIL]) + bank["rail_hold"][0]
                                 + WATT // 64)
    script.settled("band_rail_water", watered, ("band", "levels_held"))

    # One hot core among busy cores on a rail whose floors are all 0
    hot_rail = base_inputs(rng, cores, rails)
    hot_rail.update(sw_floor=[0] * cores, thermal_budget=[POWER_MAX] * cores,
                    rail_budget=[(1 << 30) - 1] * rails,
                    grant=int(3.0 * cores * WATT))
    fp = floor_prices(hot_rail, cores)
    hot_rail["thermal_budget"][0] = fp[0] // 3
    script.settled("hot_core", hot_rail, ("thermal_floored", "hot_rail_lifted"))

    # Every rail but the first held at its floors and thermally floored.
    # The first rail has one busy core over floor cores, so the unspent
    # grant decides how far its lift goes.
    slack = base_inputs(rng, cores, rails)
    slack["activity"][0] = 240000
    slack.update(sw_floor=[0 if c < PER_RAIL else 6 for c in range(cores)],
                 sw_ceiling=[15 if c == 0 else 0 if c < PER_RAIL else 6
                             for c in range(cores)],
                 committed=[8 if c == 0 else 0 if c < PER_RAIL else 6
                            for c in range(cores)],
                 thermal_budget=[POWER_MAX] * cores,
                 rail_budget=[(1 << 30) - 1] * rails)
    fp = floor_prices(slack, cores)
    for c in range(PER_RAIL, cores):
        slack["thermal_budget"][c] = fp[c] * 2 // 5
    slack["grant"] = sum(fp) + 2 * WATT
    script.settled("floored_slack", slack, ("thermal_floored", "floor_slack"))

    # Equal cores at level 8 with one thermally floored core on every rail,
    # so that the trim pass lifts a rail on which a core stays above its
    # thermal budget
    trimmed = base_inputs(rng, cores, rails)
    watts = 31.18 if build == "small" else 31.9
    trimmed.update(granularity, grant=int(watts / 16 * cores * WATT))
    fp = floor_prices(trimmed, cores)
    trimmed["thermal_budget"] = list(trimmed["thermal_budget"])
    for r in range(rails):
        trimmed["thermal_budget"][r * PER_RAIL + 1] = fp[r * PER_RAIL + 1] // 3
    script.settled("trim_hot_rail", trimmed,
                   ("trim", "trim_hot_rail", "thermal_floored"))

    # A thermally floored core held at level 8 first in every rail order,
    # so that the payer of the trim's lift must pass over it
    leading = base_inputs(rng, cores, rails)
    leading.update(granularity, grant=int(34.0 / 16 * cores * WATT))
    rot = cm.rotation(len(script.labels) + 1, cores)
    heads = [cm.rail_order(r, cores, rot)[0] for r in range(rails)]
    leading["sw_floor"] = [8 if c in heads else 2 for c in range(cores)]
    fp = floor_prices(leading, cores)
    leading["thermal_budget"] = list(leading["thermal_budget"])
    for c in heads:
        leading["thermal_budget"][c] = fp[c] // 3
    script.settled("trim_hot_first", leading,
                   ("trim", "trim_hot_rail", "trim_hot_first"))

    # Wake Power and Gradient at low levels under a large grant. The fill
    # round takes every raise, and only the package saturates.
    woke = [int(x) for x in rng.integers(0, 4, cores)]
    wide = dict(committed=woke, level=woke, sw_floor=[0] * cores,
                grant=int(3.0 * cores * WATT),
                thermal_budget=[POWER_MAX] * cores,
                rail_budget=[(1 << 30) - 1] * rails)
    used = ("fill_took_all", "moves_used", "not_saturated",
            "moves_below_ceiling", "rails_unsaturated", "rail_moves_used",
            "thermal_moves_used")
    case("power_moves_used", used, policy=cm.POLICY_POWER, pol_count=1,
         **wide)
    step = [int(x) for x in rng.integers(0, 1 << 20, cores)]
    case("gradient_moves_used", used, policy=cm.POLICY_GRADIENT,
         pol_count=1, power=step, **wide)

    # Leave the fill round too little for all its raises
    def short_fill(bank, floor_sum):
        return (floor_sum + bank["hold_total"]
                + 4 * bank["cheapest_raise"])
    case("power_package_refused",
         ("package_refused", "not_moves_used", "not_saturated",
          "rail_moves_used", "thermal_moves_used"),
         policy=cm.POLICY_POWER, pol_count=1, plan_grant=short_fill,
         **dict(wide, grant=0))

    # Cut rail 0 below its held sum on equal levels, so that it refuses a
    # fill raise while the package takes every other one
    flat = base_inputs(rng, cores, rails)
    flat.update(policy=cm.POLICY_POWER, pol_count=2, level=[6] * cores,
                committed=[6] * cores, grant=int(3.0 * cores * WATT),
                thermal_budget=[POWER_MAX] * cores,
                rail_budget=[(1 << 30) - 1] * rails)
    bank, _ = plan(flat, cores)
    fp = floor_prices(flat, cores)
    flat["rail_budget"][0] = (sum(fp[:PER_RAIL]) + bank["rail_hold"][0]
                              - WATT // 4)
    refused = ("rail_refused", "fill_took_all", "moves_used",
               "not_saturated", "moves_below_ceiling", "rails_unsaturated",
               "rail_moves_refused", "rail_moves_used", "thermal_moves_used")
    script.settled("power_rail_refused", flat, refused)
    script.settled("gradient_rail_refused",
                   dict(flat, policy=cm.POLICY_GRADIENT), refused)
    script.settled("equal_fill_took_all", dict(flat, policy=cm.POLICY_EQUAL),
                   ("fill_took_all", "not_moves_used", "not_saturated"))

    # Set the thermal budgets of cores 1 and 2 of every rail one code below
    # their raised prices in the fill round, so that those budgets alone
    # refuse their raises
    hot = [c % PER_RAIL in (1, 2) for c in range(cores)]
    held = ("fill_took_all", "moves_used", "thermal_moves_refused",
            "thermal_moves_used", "rail_moves_used")
    for label, policy, power in (("power_thermal_refused", cm.POLICY_POWER,
                                  None),
                                 ("gradient_thermal_refused",
                                  cm.POLICY_GRADIENT, step)):
        inputs = base_inputs(rng, cores, rails)
        inputs.update(wide, policy=policy, pol_count=1)
        number = len(script.labels) + 1
        raised = fill_raise(inputs, cores, cm.rotation(number, cores), power)
        inputs["thermal_budget"] = [raised[c] - 1 if hot[c] else POWER_MAX
                                    for c in range(cores)]
        script.settled(label, inputs, held, power)

    # Hold core 0 at level 12 over cores at levels 4 to 7 and leave rail 0
    # 1/64 W above its held sum under a large grant. Rail 0's water level
    # then binds core 0 below its held level while the fill round takes
    # every raise.
    bound = base_inputs(rng, cores, rails)
    uneven = [int(x) for x in rng.integers(4, 8, cores)]
    uneven[0] = 12
    bound.update(policy=cm.POLICY_POWER, pol_count=2, committed=uneven,
                 ceiling=[15] * cores, grant=int(3.0 * cores * WATT),
                 thermal_budget=[POWER_MAX] * cores,
                 rail_budget=[(1 << 30) - 1] * rails)
    bank, _ = plan(bound, cores)
    fp = floor_prices(bound, cores)
    bound["rail_budget"][0] = (sum(fp[:PER_RAIL]) + bank["rail_hold"][0]
                               + WATT // 64)
    script.settled("power_rail_bound", bound,
                   ("rail_moves_bound", "rail_moves_refused",
                    "rail_moves_used", "fill_took_all", "moves_used"))

    # Give the other cores of rail 0 thermal budgets at their held prices.
    # With core 0 held down, rail 0 runs at a lower voltage, so their raises
    # in the fill round fit the budgets that bind them.
    hot = dict(bound, thermal_budget=[
        fp[c] + bank["hold"][c] if 0 < c < PER_RAIL else POWER_MAX
        for c in range(cores)])
    script.settled("power_thermal_bound", hot,
                   ("thermal_moves_bound", "thermal_moves_refused",
                    "thermal_moves_used", "rail_moves_used", "moves_used"))
    return script


def check_late_change(inputs, cores, rails):
    """Stop unless the late change's window price at Favg differs from the
    price at its closing level, so that the case can catch the old rule."""
    cfg = config_of(inputs)
    terms, _ = cm.commit_terms(cfg, inputs["activity"], unit_of(inputs),
                               inputs["gated"])
    window_freq = favg_of(inputs)
    closing = [inputs["freq"][lvl] for lvl in inputs["level"]]
    scale, vavg = rail_window_of(inputs)
    args = (inputs["committed"], inputs["rail_recip"], rails, None, scale,
            vavg)
    at_favg = cm.predict(cfg, terms, inputs["temp"], inputs["level"],
                         window_freq, *args)
    at_close = cm.predict(cfg, terms, inputs["temp"], inputs["level"],
                          closing, *args)
    print(f"late_level_change: pkg_pred_delta {at_favg[0] / WATT:.3f} W at "
          f"Favg, {at_close[0] / WATT:.3f} W at the closing level")
    if at_favg == at_close:
        raise ValueError("late_level_change does not tell Favg from the "
                         "closing level")


def overlaps(build, cores, rails, jobs, seed):
    """Capping results in every phase of the work that follows a commit."""
    rng = np.random.default_rng(seed)
    script = Script("overlap", cores, rails, jobs)
    prep_first = script.prep[0]
    pred_first = script.publish[1]
    demand_first, scan_start, _ = script.demand
    complete = scan_start + jobs.scan
    offsets = sorted({0, 1, 2, prep_first, prep_first + 3, pred_first - 1,
                      pred_first, pred_first + 5, demand_first - 1,
                      demand_first, demand_first + 1,
                      demand_first + jobs.demand // 2, scan_start - 1,
                      scan_start, scan_start + 1,
                      scan_start + jobs.scan // 2, complete - 2,
                      complete - 1, complete, complete + 1, complete + 2})

    # The commit's own cycle gives the longest latency, so it runs under
    # every policy
    runs = [(offset, number % 6) for number, offset in enumerate(offsets)]
    runs += [(0, policy) for policy in range(1, 6)]
    for offset, policy in runs:
        inputs = base_inputs(rng, cores, rails)
        raising = policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT)
        inputs.update(policy=policy, pol_count=12,
                      pol_class=[c % 3 for c in range(cores)],
                      activity=[int(x) for x in
                                rng.integers(20000, 200000, cores)],
                      committed=[int(x) for x in rng.integers(5, 11, cores)],
                      grant=int((3.0 if raising else rng.uniform(1.7, 2.6))
                                * cores * WATT))
        script.settled(f"before_offset_{offset}", inputs)

        # Swap busy and quiet cores, so that the old and new banks differ
        top = max(inputs["activity"]) + min(inputs["activity"])
        inputs["activity"] = [top - a for a in inputs["activity"]]
        inputs["power"] = [a * 8 for a in inputs["activity"]]
        script.load(inputs)
        script.wait(2)
        script.commit()
        script.wait(offset)
        script.grant(f"offset_{offset}")
        script.wait(script.allocation_gap() + script.settle)
        script.grant(f"after_offset_{offset}")
        script.wait(script.allocation_gap() + script.settle)
    return script


def random_test(build, cores, rails, jobs, seed, count):
    """Random inputs, policies and timing."""
    rng = np.random.default_rng(seed)
    script = Script("random", cores, rails, jobs)
    for number in range(count):
        inputs = random_inputs(rng, cores, rails)
        script.load(inputs)
        script.wait(2)
        script.commit()
        script.wait(int(rng.integers(1, script.settle + 40)))
        script.grant(f"random_{number}")
        script.wait(script.allocation_gap())
        if rng.random() < 0.5:
            script.policy(int(rng.integers(0, 6)), int(rng.integers(0, 64)))
        if rng.random() < 0.3:
            script.budget(int(rng.uniform(0.3, 3.0) * cores * WATT),
                          inputs["rail_budget"], inputs["thermal_budget"])
        script.wait(int(rng.integers(0, 30)))
        script.commit()
        script.wait(int(rng.integers(1, script.settle + 40)))
        script.grant(f"random_{number}_again")
        script.wait(script.allocation_gap() + script.settle)
    return script


def race_test(build, cores, rails, jobs, seed):
    """A second capping result while an allocation runs or is pending."""
    rng = np.random.default_rng(seed)
    script = Script("race", cores, rails, jobs)
    alloc = jobs.alloc
    steps = sorted({0, 1, 2, alloc // 8, alloc // 4, 3 * alloc // 8,
                    alloc // 2, 5 * alloc // 8, 3 * alloc // 4,
                    7 * alloc // 8, alloc - 12, alloc - 3, alloc - 2,
                    alloc - 1, alloc})
    gap = script.allocation_gap() + jobs.restart + jobs.prep + script.settle

    def second_inputs(number):
        policy = (number + 3) % 6
        raising = policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT)
        grant = int((3.0 if raising else rng.uniform(1.2, 2.8)) * cores * WATT)
        rail = [int(rng.uniform(2.0, 3.2) * (cores // rails) * WATT)
                for _ in range(rails)]
        thermal = [int(x) for x in rng.integers(WATT, 4 * WATT, cores)]
        return policy, grant, rail, thermal

    def settle_run(label, number):
        inputs = base_inputs(rng, cores, rails)
        policy = number % 6
        raising = policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT)
        inputs.update(policy=policy, pol_count=12,
                      pol_class=[c % 3 for c in range(cores)],
                      activity=[int(x) for x in
                                rng.integers(20000, 200000, cores)],
                      committed=[int(x) for x in rng.integers(5, 11, cores)],
                      grant=int((3.0 if raising else rng.uniform(1.7, 2.6))
                                * cores * WATT))
        script.settled(label, inputs)
        return inputs

    # Change the ceilings too where no commit work is near
    def second(label, number, inputs=None):
        policy, grant, rail, thermal = second_inputs(number)
        if inputs is None:
            script.policy(policy, 20)
            script.budget(grant, rail, thermal)
        else:
            changed = copy.deepcopy(inputs)
            changed.update(policy=policy, pol_count=20, grant=grant,
                           rail_budget=rail, thermal_budget=thermal,
                           sw_ceiling=[int(x) for x in
                                       rng.integers(5, 16, cores)])
            script.load(changed)
        script.grant(label)

    # A result in every step of a running allocation, the cycle in which
    # its guard ends and the cycle after
    for number, step in enumerate(steps):
        inputs = settle_run(f"race_before_{step}", number)
        script.grant(f"race_first_{step}", dropped=step < alloc - 1)
        script.wait(2 + step)
        second(f"race_second_{step}", number, inputs)
        script.wait(gap)

    # A result that replaces a pending one, held behind the commit work
    number = len(steps)
    inputs = settle_run("race_before_pending", number)
    script.commit()
    script.wait(1)
    script.grant("race_pending_first", dropped=True)
    script.wait(3)
    second("race_pending_second", number)
    script.wait(gap)

    # A commit in each cycle of the restart's wait and the one after
    for delay in range(jobs.restart):
        number += 1
        inputs = settle_run(f"race_before_commit_{delay}", number)
        script.grant(f"race_first_commit_{delay}", dropped=True)
        script.wait(2 + alloc // 3)
        second(f"race_second_commit_{delay}", number)
        script.wait(delay)
        script.commit()
        script.wait(gap)
    return script


def rotation_test(build, cores, rails, jobs, seed):
    """Equal cores over a whole turn of the rotation and past its wrap."""
    rng = np.random.default_rng(seed)
    script = Script("rotation", cores, rails, jobs)
    inputs = base_inputs(rng, cores, rails)
    inputs.update(activity=[126000] * cores,
                  grant=int(2.035 * cores * WATT),
                  rail_budget=[(1 << 30) - 1] * rails,
                  thermal_budget=[POWER_MAX] * cores, temp=[400] * cores)
    script.settled("rotation_start", inputs)
    script.wait(script.allocation_gap())
    for number in range(cm.ROTATE_EVERY * (cores + 2)):
        script.grant(f"rotation_{number}")
        script.wait(script.allocation_gap())
    return script


def reset_test(build, cores, rails, jobs, seed):
    """An allocation before the first commit, then ordinary ones."""
    rng = np.random.default_rng(seed)
    script = Script("reset", cores, rails, jobs)
    inputs = base_inputs(rng, cores, rails)
    inputs["sw_floor"] = [int(x) for x in rng.integers(0, 8, cores)]
    inputs["policy"] = cm.POLICY_POWER
    script.load(inputs)
    script.wait(4)
    script.grant("before_commit")
    script.wait(script.allocation_gap())

    # Equal cores, whose fill round shows where the rotation stands
    inputs = base_inputs(rng, cores, rails)
    inputs.update(activity=[126000] * cores,
                  grant=int(32.56 / 16 * cores * WATT),
                  rail_budget=[(1 << 30) - 1] * rails,
                  thermal_budget=[POWER_MAX] * cores, temp=[400] * cores)
    script.load(inputs)
    script.wait(2)
    for number in range(cm.ROTATE_EVERY - 1):
        script.grant(f"before_commit_equal_{number}")
        script.wait(script.allocation_gap())
    script.commit()
    script.wait(script.settle)
    script.grant("first_bank", ("rotation_matters",))
    script.wait(script.allocation_gap())
    return script


def outcome(script):
    """Every allocation's levels, budgets and reasons and every predictor
    delta that the model gives a script."""
    targets, preds, _, _ = simulate(script)
    return ([(item["label"], item["result"]["level"],
              item["result"]["budget"], item["result"]["reason"])
             for item in targets], [item["delta"] for item in preds])


def sampling_test(build, cores, rails, jobs, seed):
    """Configuration writes around a commit and committed levels that change
    as the predictor or the demand pass starts."""
    rng = np.random.default_rng(seed)
    script = Script("sampling", cores, rails, jobs)

    # A capping result ahead of the commit latches the limits that the
    # demand pass prices the committed levels within
    commit_at = 4 + script.allocation_gap()
    pred_first = commit_at + script.publish[1]
    demand_first = commit_at + script.demand[0]
    length = commit_at + script.settle + script.allocation_gap()

    def place(target, steps):
        """Add timed steps, each (cycle from the case's start, action)."""
        start = target.now
        for offset, action in sorted(steps, key=lambda step: step[0]):
            target.now = start + offset
            action(target)
        target.now = start + max(length, max(step[0] for step in steps) + 1)

    def case(label, steps, moved_step, moved_to):
        """Add a case whose results must change when the timed step moves,
        so that a job taking it in the wrong cycle cannot pass."""
        probes = []
        for when in (moved_step[0], moved_to):
            probe = Script(label, cores, rails, jobs)
            place(probe, steps + [(when, moved_step[1])])
            probes.append(outcome(probe))
        if probes[0] == probes[1]:
            raise ValueError(f"{build} {label}: moving the write from cycle "
                             f"{moved_step[0]} to {moved_to} changes nothing")
        place(script, steps + [moved_step])
        print(f"{build} {label}: write in cycle {moved_step[0]} of the case")

    def window_inputs(policy):
        inputs = base_inputs(rng, cores, rails)
        inputs.update(
            policy=policy, wake_activity=0x1000,
            activity=[int(x) for x in rng.integers(60000, 140000, cores)],
            gated=[int(c % 4 == 3) for c in range(cores)],
            committed=[int(x) for x in rng.integers(5, 11, cores)])
        inputs["power"] = [a * 8 for a in inputs["activity"]]

        # Pin the estimate bank to the loaded tables, because a later table
        # write must not move what the estimator measured
        inputs["act_unit"] = unit_of(inputs)
        inputs["favg"] = favg_of(inputs)
        inputs["rail_scale"], inputs["rail_vavg"] = rail_window_of(inputs)
        return inputs

    def other_config(inputs):
        changed = copy.deepcopy(inputs)
        changed.update(
            wake_activity=0x9000, min_activity=100000,
            freq=[int(f * 0.8) for f in inputs["freq"]],
            grid=[int(g * 1.3) for g in inputs["grid"]],
            vmin=[v + 4 for v in inputs["vmin"]])
        return changed

    def load(values):
        return lambda target: target.load(values)

    def commit(target):
        target.commit()

    def grant(label):
        return lambda target: target.grant(label)

    def write(values):
        return lambda target: target.config(values)

    def change(values):
        return lambda target: target.levels(values)

    # A write from 4 cycles before the commit's window_done to 11 after it
    for offset in range(-4, 12):
        inputs = window_inputs(cm.POLICY_EQUAL)
        at = commit_at + offset
        case(f"config_{offset}",
             [(0, load(inputs)), (2, grant(f"config_first_{offset}")),
              (commit_at, commit),
              (commit_at + script.settle, grant(f"config_{offset}"))],
             (at, write(other_config(inputs))),
             commit_at + 1 if offset <= 0 else commit_at - 1)

    # A write while the commit work waits behind an allocation
    for delay in (1, jobs.alloc // 2, jobs.alloc - 10):
        inputs = window_inputs(cm.POLICY_EQUAL)
        first = 4
        held = first + 5
        case(f"config_held_{delay}",
             [(0, load(inputs)), (first, grant(f"config_held_first_{delay}")),
              (held, commit),
              (first + script.allocation_gap() + script.settle,
               grant(f"config_held_{delay}"))],
             (held + delay, write(other_config(inputs))), held - 1)

    # Committed levels that change around the first cycle of the predictor
    # and of the demand pass
    def patterns(inputs):
        down = copy.deepcopy(inputs)
        down["committed"] = [4] * cores
        lift = copy.deepcopy(inputs)
        lift["committed"] = [12 if c % PER_RAIL == 3 else level
                             for c, level in enumerate(inputs["committed"])]
        fault = copy.deepcopy(inputs)
        fault["core_fault"] = [int(c % PER_RAIL == 1) for c in range(cores)]
        fault["ceiling"] = [13 if c % PER_RAIL == 1 else level
                            for c, level in enumerate(inputs["ceiling"])]
        return [("down", down), ("lift", lift), ("fault", fault)]

    for job, first, policy in (("pred", pred_first, cm.POLICY_EQUAL),
                               ("demand", demand_first, cm.POLICY_POWER)):
        for offset in (-1, 0, 1):
            inputs = window_inputs(policy)
            inputs.update(committed=[8] * cores, ceiling=[8] * cores)

            # Give Power a grant that raises the held levels, where the
            # bank's present levels decide the result
            if job == "demand":
                inputs["grant"] = int(3.0 * cores * WATT)
            for name, changed in patterns(inputs):
                label = f"{job}_{name}_{offset}"
                case(label,
                     [(0, load(inputs)), (2, grant(f"{label}_first")),
                      (commit_at, commit),
                      (commit_at + script.settle, grant(label))],
                     (first + offset, change(changed)),
                     first + 1 if offset <= 0 else first)
    return script


def price_faults(result, inputs, cores, rails):
    """The allocation's price against the grant, the rail budgets and the
    thermal budgets, where the floors alone fit them."""
    faults = []
    price = result["price"]
    if not result["pkg_floored"] and sum(price) > inputs["grant"]:
        faults.append(f"priced {sum(price)} above the grant {inputs['grant']}")
    for r in range(rails):
        part = sum(price[r * PER_RAIL:(r + 1) * PER_RAIL])
        if not result["rail_floored"][r] and part > inputs["rail_budget"][r]:
            faults.append(f"rail {r} priced {part} above its budget "
                          f"{inputs['rail_budget'][r]}")
    for c in range(cores):
        if not result["thermal_floored"][c] and \
                price[c] > inputs["thermal_budget"][c]:
            faults.append(f"core {c} priced {price[c]} above its thermal "
                          f"budget {inputs['thermal_budget'][c]}")
    return faults


def report(build, targets, summary):
    """Print every allocation and check the model's own results."""
    faults = []
    cores, rails = BUILDS[build]
    for item in targets:
        result = item["result"]
        inputs = item["inputs"]
        grant = inputs["grant"]
        priced = sum(result["price"])
        budgets = sum(result["budget"])
        tags = item["tags"]
        print(f"{build} {item['label']:<34} {POLICY_NAMES[item['policy']]:<8}"
              f" grant {grant / WATT:8.3f} W  priced {priced / WATT:8.3f} W"
              f"  budgets {budgets / WATT:8.3f} W  latency "
              f"{item['latency']}  {' '.join(sorted(tags))}")
        missing = item["needs"] - tags
        if missing:
            faults.append(f"{build} {item['label']}: the model did not take "
                          f"{', '.join(sorted(missing))}")
        faults += [f"{build} {item['label']}: {text}" for text in
                   cm.check_budgets(grant, inputs["rail_budget"],
                                    inputs["thermal_budget"],
                                    result["budget"])]
        faults += [f"{build} {item['label']}: {text}" for text in
                   price_faults(result, inputs, cores, rails)]
        limits = item["limits"]
        for c, level in enumerate(result["level"]):
            if not limits.floor[c] <= level <= limits.ceiling[c]:
                faults.append(f"{build} {item['label']}: core {c} at level "
                              f"{level} outside {limits.floor[c]}.."
                              f"{limits.ceiling[c]}")
        if item["latency"] > LATENCY_LIMIT:
            faults.append(f"{build} {item['label']}: latency "
                          f"{item['latency']} above {LATENCY_LIMIT}")
        if item["label"] in ("wake_first", "wake_after_gating"):
            print(f"{build} {item['label']}: {priced / WATT:.3f} W of "
                  f"{grant / WATT:.3f} W priced")
        if item["label"] in ("equal_load", "one_busy_per_rail",
                             "equal_level8", "capped_priority",
                             "capped_equal"):
            summary[(item["label"], build)] = (priced, grant)

    # Latency of the results that arrive during an allocation
    race = [item for item in targets if item["label"].startswith("race_")
            and not item["label"].startswith("race_before")]
    if race:
        longest = max(item["latency"] for item in race)
        print(f"{build}: {len(race)} results served in the race cases, "
              f"longest latency {longest} cycles")

    # Results during the commit work, predictor, demand pass and scan must
    # tell the banks apart, or a wrong bank would go unseen
    overlap = [item for item in targets
               if item["label"].startswith("offset_")]
    telling = [item for item in overlap if "bank_matters" in item["tags"]]
    if overlap:
        print(f"{build}: {len(telling)} of {len(overlap)} results during the "
              f"work after a commit tell the banks apart")
        if len(telling) < len(overlap) - 2:
            faults.append(f"{build}: only {len(telling)} of {len(overlap)} "
                          f"overlap cases tell the banks apart")
    return faults


def main():
    out_dir = os.environ.get("MSK_BUILD_DIR", "build/test")
    os.makedirs(out_dir, exist_ok=True)
    faults = []

    # Reciprocal of the demand sum over every mantissa
    print("checking recip(H) over the 2^15 values of m >> 14")
    bad, largest, gap = cm.check_recip()
    print(f"recip: {len(bad)} values above 2^46 / m, largest y2 {largest}, "
          f"at most {gap} codes below the bound")
    if bad:
        faults.append(f"recip above 2^46 / m for m >> 14 in {bad[:4]}")
    if largest >= 1 << 17:
        faults.append(f"recip {largest} does not fit 17 bits")

    summary = {}
    for build, (cores, rails) in BUILDS.items():
        jobs = cm.allocator_jobs(cores, rails)
        print(f"{build} build: commit work {jobs.prep}, allocation "
              f"{jobs.alloc}, predictor {jobs.pred}, demand pass "
              f"{jobs.demand}, scan {jobs.scan} cycles")
        seed = 20 + len(build)
        for script in (directed(build, cores, rails, jobs, seed),
                       overlaps(build, cores, rails, jobs, seed + 1),
                       random_test(build, cores, rails, jobs, seed + 2, 40),
                       reset_test(build, cores, rails, jobs, seed + 3),
                       rotation_test(build, cores, rails, jobs, seed + 4),
                       race_test(build, cores, rails, jobs, seed + 5),
                       sampling_test(build, cores, rails, jobs, seed + 6)):
            print(f"writing {build} {script.name}: {len(script.events)} "
                  f"events")
            targets = write_test(script, out_dir, build)
            faults += report(build, targets, summary)

    # Spending of the grant under equal share
    print("spending of the grant, equal share (priced sum of grant)")
    for label in ("equal_load", "one_busy_per_rail", "equal_level8",
                  "capped_priority", "capped_equal"):
        row = [label]
        for build in BUILDS:
            priced, grant = summary[(label, build)]
            row.append(f"{priced / WATT:.3f} W of {grant / WATT:.3f} W")
        print("  " + "  ".join(row))

    print(f"allocator cases written to {out_dir}")
    for text in faults:
        print("  " + text)
    if faults:
        print(f"TEST FAILED: {len(faults)} faults")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
