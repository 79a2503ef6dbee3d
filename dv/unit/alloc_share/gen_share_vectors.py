#!/usr/bin/env python3
"""Allocator share step vectors and expected limits"""

import argparse
import os
import random
import sys
from pathlib import Path

BUILDS = {"large": (64, 8), "small": (16, 2)}
VECTORS = {"large": 700, "small": 900}

POWER_W = 24
POWER_MAX = (1 << POWER_W) - 1
BUDGET_MAX = (1 << 30) - 1
CLASSES = 16
POL_COUNT_MAX = 63
RECIP_SHIFT = 17

EQUAL, PRIORITY, POWER, GRADIENT, DEMAND, HYBRID = range(6)
POLICY_NAMES = ["equal", "priority", "power", "gradient", "demand", "hybrid"]
LIMIT_PACKAGE, LIMIT_RAIL, LIMIT_THERMAL = 1, 2, 3


def pos(value):
    return max(value, 0)


def sat(value, bits):
    return min(value, (1 << bits) - 1)


def q(value, count):
    """Water level: value times the rounded-down reciprocal of count."""
    if count == 0:
        return 0
    return (value * ((1 << RECIP_SHIFT) // count)) >> RECIP_SHIFT


def demand_recip(total):
    """Table seed and two Newton steps, returning (y, n)."""
    if total == 0:
        return 0, 0
    n = total.bit_length() - 1
    m = total << (29 - n)
    x = (m >> 14) + 1
    y = (1 << 22) // (33 + ((m >> 24) & 0x1F))
    for _ in range(2):
        p = ((x * y) >> 16) + 1
        y = (y * ((1 << 17) - p)) >> 16
    if y * m > 1 << 46:
        raise AssertionError(f"recip({total}) = {y} is above 2^46 / m")
    return y, n


class Bank:
    """Demand bank of one scan, built from the demand pass values."""

    def __init__(self, cores, rails, h, hh, hu, hd, cl, pw, gr, ua, da, lift=None,
                 cheap=None):
        per_rail = cores // rails
        lift = lift or [False] * cores
        self.h, self.hh, self.hu, self.cl, self.ua, self.da = h, hh, hu, cl, ua, da
        self.sv = [pos(hh[c] - hd[c]) for c in range(cores)]
        cu = [pos(hu[c] - hh[c]) for c in range(cores)]
        self.ek = [sum(min(h[j], h[c]) for j in range(cores)) for c in range(cores)]
        self.qk = [sum(h[j] for j in range(cores) if cl[j] < cl[c]) +
                   sum(min(h[j], h[c]) for j in range(cores) if cl[j] == cl[c])
                   for c in range(cores)]
        self.rk = []
        for c in range(cores):
            base = (c // per_rail) * per_rail
            self.rk.append(sum(min(h[j], h[c]) for j in range(base, base + per_rail)))
        power_raise = [(int(not ua[c]), pw[c], c) for c in range(cores)]
        power_cut = [(int(da[c]), pw[c], c) for c in range(cores)]
        gradient_raise = [(int(not ua[c]), gr[c], pw[c], c) for c in range(cores)]
        gradient_cut = [(int(da[c]), gr[c], pw[c], c) for c in range(cores)]

        def rank(order):
            return [sum(order[j] < order[c] for j in range(cores)) for c in range(cores)]

        def prefix(order):
            return [sum(cu[j] for j in range(cores) if order[j] <= order[c])
                    for c in range(cores)]

        def suffix(order):
            return [sum(self.sv[j] for j in range(cores) if order[j] > order[c])
                    for c in range(cores)]

        self.np, self.nq = rank(power_raise), rank(power_cut)
        self.ng, self.nh = rank(gradient_raise), rank(gradient_cut)
        self.uk, self.gk = prefix(power_raise), prefix(gradient_raise)
        self.vq, self.vh = suffix(power_cut), suffix(gradient_cut)
        self.total = sum(h)
        self.hold_total = sum(hh)
        self.y, self.n = demand_recip(self.total)
        level_costs = [cu[c] for c in range(cores) if ua[c] and not lift[c]]
        self.mc = min(level_costs) if level_costs else POWER_MAX
        if cheap is not None:
            self.mc = cheap
        self.hr = [sum(hh[r * per_rail:(r + 1) * per_rail]) for r in range(rails)]


def cut_cores(case, cores):
    """Ranked cores of a Power or Gradient cut, and the cores it cuts: those
    whose cut key is below the held prices' excess over the remainder."""
    bank, policy = case["bank"], case["policy"]
    if policy == POWER:
        cut_rank, cut_key = bank.nq, bank.vq
    else:
        cut_rank, cut_key = bank.nh, bank.vh
    count = min(case["count"], cores)
    excess = bank.hold_total - case["R"]
    ranked = [bank.da[c] and cut_rank[c] >= cores - count for c in range(cores)]
    cut = [ranked[c] and cut_key[c] < excess for c in range(cores)]
    return ranked, cut, cut_key


def water_shares(case, key):
    """Equal share water-fill of the package remainder by equal or priority keys."""
    bank, act, rem = case["bank"], case["act"], case["R"]
    cores = len(act)
    satd = [key[c] <= rem for c in range(cores)]
    served = sum(bank.h[c] for c in range(cores) if act[c] and satd[c])
    return satd, served


def shares(case, cores, stats):
    """Package share of every core under the case's policy."""
    bank, act, policy, rem = case["bank"], case["act"], case["policy"], case["R"]
    h = bank.h
    case["held_band"] = False
    case["cut_edge"] = []

    def equal():
        satd, served = water_shares(case, bank.ek)
        count = sum(1 for c in range(cores) if act[c] and not satd[c])
        level = q(pos(rem - served), count)
        stats.add("equal: some cores below the water level" if count else
                  "equal: every active core served")
        return [h[c] if satd[c] else min(h[c], level) for c in range(cores)]

    if policy in (EQUAL, HYBRID):
        share = equal()
    elif policy == PRIORITY:
        satd, served = water_shares(case, bank.qk)
        open_classes = [bank.cl[c] for c in range(cores) if act[c] and not satd[c]]
        lowest = min(open_classes) if open_classes else None
        count = sum(1 for c in range(cores)
                    if act[c] and not satd[c] and bank.cl[c] == lowest)
        level = q(pos(rem - served), count)
        if lowest is not None and any(cl > lowest for cl in open_classes):
            stats.add("priority: later classes left out")
        if lowest is not None and any(act[c] and satd[c] and bank.cl[c] == lowest
                                      for c in range(cores)):
            stats.add("priority: partial class")
        share = [h[c] if satd[c] else (min(h[c], level) if bank.cl[c] == lowest else 0)
                 for c in range(cores)]
    elif policy == DEMAND:
        rho = (min(pos(rem), bank.total) * bank.y) >> (bank.n + 1)
        if rho > 1 << 16:
            raise AssertionError(f"rho {rho} is above 2^16")
        stats.add("demand: remainder below the total demand" if rem < bank.total else
                  "demand: remainder covers the total demand")
        share = [(h[c] * rho) >> 16 for c in range(cores)]
    else:
        if policy == POWER:
            raise_rank, prefix = bank.np, bank.uk
        else:
            raise_rank, prefix = bank.ng, bank.gk
        count = min(case["count"], cores)
        per_rail = cores // len(case["Q"])
        gap = bank.hold_total <= rem and rem - bank.hold_total < bank.mc
        rails_hold = all(bank.hr[r] <= case["Q"][r] for r in range(len(case["Q"])))
        cores_hold = all(bank.hh[c] == 0 or case["fp"][c] + bank.hh[c] <= case["tb"][c]
                         for c in range(cores))
        band = gap and rails_hold and cores_hold
        case["held_band"] = band
        if gap:
            stats.add("power/gradient: band %s" % (
                "holds" if band else "ended by a rail" if not rails_hold else
                "ended by a thermal budget"))
        elif bank.hold_total <= rem and rem - bank.hold_total == bank.mc:
            stats.add("power/gradient: unspent grant at the cheapest raise")
        if bank.hold_total <= rem:
            fit = [bank.ua[c] and raise_rank[c] < count and
                   prefix[c] <= rem - bank.hold_total for c in range(cores)]
            if band and any(fit[c] and bank.hu[c] != bank.hh[c] for c in range(cores)):
                stats.add("power/gradient: band stops a raise")
            raise_ = [fit[c] and not band for c in range(cores)]
            stats.add("power/gradient: raise of %s cores" %
                      ("some" if any(raise_) else "no"))
            share = [bank.hu[c] if raise_[c] else bank.hh[c] for c in range(cores)]
        else:
            ranked, cut, cut_key = cut_cores(case, cores)
            saving = sum(bank.sv[c] for c in range(cores) if cut[c])
            excess = bank.hold_total - rem
            if bank.hold_total - saving <= rem:
                # Note the ranked cores whose keys sit at the edge of the cut
                case["cut_edge"] = [
                    (c, cut_key[c] - excess) for c in range(cores)
                    if ranked[c] and bank.sv[c] and -1 <= cut_key[c] - excess <= 0]
                stats.add("power/gradient: cut")
                if any(cut) and cut != ranked:
                    stats.add("power/gradient: cut of fewer cores than ranked")
                if cut == ranked and sum(ranked) > 1:
                    stats.add("power/gradient: cut of every ranked core")
                if bank.hold_total - saving == rem:
                    stats.add("power/gradient: cut covers the excess exactly")
                share = [bank.hh[c] - bank.sv[c] if cut[c] else bank.hh[c]
                         for c in range(cores)]
            else:
                stats.add("power/gradient: cut falls back to equal share")
                share = equal()
    return [share[c] if act[c] else 0 for c in range(cores)]


def rail_shares(case, cores, rails):
    """Rail water-fill of every rail's remainder, or the held shares inside
    the band of Power and Gradient."""
    bank, act = case["bank"], case["act"]
    per_rail = cores // rails
    share = []
    for r in range(rails):
        members = range(r * per_rail, (r + 1) * per_rail)
        satd = {c: bank.rk[c] <= case["Q"][r] for c in members}
        served = sum(bank.h[c] for c in members if act[c] and satd[c])
        count = sum(1 for c in members if act[c] and not satd[c])
        level = q(pos(case["Q"][r] - served), count)
        for c in members:
            value = bank.h[c] if satd[c] else min(bank.h[c], level)
            if case["held_band"]:
                value = max(value, bank.hh[c])
            share.append(value if act[c] else 0)
    return share


def expected(case, cores, rails, stats):
    """Core budgets, binding limits and floored flags of one case."""
    per_rail = cores // rails
    fp, tb = case["fp"], case["tb"]
    pkg_floored = case["F"] > case["G"]
    rail_floored = [case["FR"][r] > case["RB"][r] for r in range(rails)]
    sh = shares(case, cores, stats)
    rh = rail_shares(case, cores, rails)
    if case["held_band"]:
        case["held_band"] = False
        if rail_shares(case, cores, rails) != rh:
            stats.add("power/gradient: band holds shares above a rail's water level")
        case["held_band"] = True

    # The share rules keep every sum within its remainder
    if not pkg_floored and sum(sh) > case["R"]:
        raise AssertionError(f"shares {sum(sh)} above the remainder {case['R']}")
    # Inside the band a rail share may pass the water level, and the package
    # share then holds the rail's sum
    for r in range(rails):
        members = range(r * per_rail, (r + 1) * per_rail)
        if case["held_band"]:
            part = sum(min(sh[c], rh[c]) for c in members)
        else:
            part = sum(rh[c] for c in members)
        if not rail_floored[r] and part > case["Q"][r]:
            raise AssertionError(f"rail {r} shares above its remainder")

    budget, binding = [], []
    for c in range(cores):
        r = c // per_rail
        if pkg_floored:
            lp = min(fp[c], case["G"] >> (cores.bit_length() - 1))
        else:
            lp = sat(fp[c] + sh[c], POWER_W)
        if rail_floored[r]:
            lr = min(fp[c], case["RB"][r] >> 3)
        else:
            lr = sat(fp[c] + rh[c], POWER_W)
        if tb[c] <= lr and tb[c] <= lp:
            budget.append(tb[c])
            binding.append(LIMIT_THERMAL)
        elif lr <= lp:
            budget.append(lr)
            binding.append(LIMIT_RAIL)
        else:
            budget.append(lp)
            binding.append(LIMIT_PACKAGE)
        stats.add(f"binding {['', 'package', 'rail', 'thermal'][binding[-1]]}")
        for core, offset in case["cut_edge"]:
            if core == c and binding[-1] == LIMIT_PACKAGE and not pkg_floored:
                stats.add("power/gradient: cut key one code below the excess, core cut"
                          if offset else "power/gradient: cut key at the excess, core kept")
        if tb[c] in (lp, lr) and binding[-1] == LIMIT_THERMAL:
            stats.add("binding tie won by thermal")
        if lr == lp and binding[-1] == LIMIT_RAIL:
            stats.add("binding tie won by rail")
    thermal_floored = [fp[c] > tb[c] for c in range(cores)]
    if pkg_floored:
        stats.add("package floored")
    if any(rail_floored):
        stats.add("rail floored")
    if any(thermal_floored):
        stats.add("thermal floored")
    return budget, binding, pkg_floored, rail_floored, thermal_floored, (sh, rh)


class Stats:
    def __init__(self):
        self.seen = {}

    def add(self, name):
        self.seen[name] = self.seen.get(name, 0) + 1


def draw_values(rng, cores, mode):
    """Demand-like 24-bit values in one of several shapes."""
    if mode == "zero":
        return [0] * cores
    if mode == "max":
        return [POWER_MAX] * cores
    if mode == "ties":
        pool = [rng.randrange(0, 1 << 20) for _ in range(3)]
        return [rng.choice(pool) for _ in range(cores)]
    if mode == "small":
        return [rng.randrange(0, 1 << 12) for _ in range(cores)]
    if mode == "sparse":
        return [rng.randrange(0, POWER_MAX + 1) if rng.random() < 0.3 else 0
                for _ in range(cores)]
    return [rng.randrange(0, POWER_MAX + 1) >> rng.randrange(0, 12) for _ in range(cores)]


def make_case(rng, cores, rails, policy, shape):
    """Random inputs of one capture."""
    per_rail = cores // rails
    h = draw_values(rng, cores, shape)
    hh = [rng.randrange(0, v + 1) if rng.random() < 0.9 else rng.randrange(0, POWER_MAX + 1)
          for v in h]
    hu = [min(POWER_MAX, v + (rng.randrange(0, 1 << rng.randrange(1, 22))))
          if rng.random() < 0.85 else rng.randrange(0, POWER_MAX + 1) for v in hh]
    hd = [rng.randrange(0, v + 1) if rng.random() < 0.85 else rng.randrange(0, POWER_MAX + 1)
          for v in hh]
    classes = rng.choice([1, 2, 4, CLASSES])
    cl = [rng.randrange(0, classes) for _ in range(cores)]
    pw = [rng.randrange(0, 1 << rng.choice([4, 24])) for _ in range(cores)]
    pwp = [rng.randrange(0, 1 << 24) if rng.random() < 0.7 else pw[c] for c in range(cores)]
    gr = [pw[c] - pwp[c] for c in range(cores)]
    chance = rng.choice([1.0, 0.9, 0.5, 0.0])
    act = [rng.random() < chance for _ in range(cores)]

    # Raise and cut bits mostly follow the activity, as the demand pass sets them
    ua = [act[c] and rng.random() < 0.8 if rng.random() < 0.9 else rng.random() < 0.5
          for c in range(cores)]
    da = [act[c] and rng.random() < 0.8 if rng.random() < 0.9 else rng.random() < 0.5
          for c in range(cores)]
    # Mark the cheaper raises as lifts in some cases, so that the band can
    # stop a raise that fits
    lift = [rng.random() < 0.5 for _ in range(cores)]
    if rng.random() < 0.3:
        costs = sorted(pos(hu[c] - hh[c]) for c in range(cores) if ua[c])
        middle = costs[len(costs) // 2] if costs else 0
        lift = [pos(hu[c] - hh[c]) < middle for c in range(cores)]
    bank = Bank(cores, rails, h, hh, hu, hd, cl, pw, gr, ua, da, lift)
    fp_shape = rng.choice(["small", "spread", "zero", "max"])
    fp = draw_values(rng, cores, fp_shape)
    floor_total = sum(fp)
    floor_rail = [sum(fp[r * per_rail:(r + 1) * per_rail]) for r in range(rails)]

    # Grant around the interesting remainders of the policy
    count = rng.choice([0, 1, 2, 3, rng.randrange(0, min(cores, POL_COUNT_MAX) + 1),
                        rng.randrange(0, 64), 63])
    pick = rng.random()
    if pick < 0.08:
        grant = rng.randrange(0, floor_total + 1) if floor_total else 0
    elif pick < 0.12:
        grant = rng.randrange(0, BUDGET_MAX + 1)
    elif policy in (POWER, GRADIENT) and pick < 0.8:
        # Take the excess at a ranked core's cut key, one code above it, or
        # anywhere up to and past the savings of every ranked core
        ranked, _, cut_key = cut_cores(dict(policy=policy, count=count, bank=bank, R=0),
                                       cores)
        saving = sum(bank.sv[c] for c in range(cores) if ranked[c])
        keys = [cut_key[c] for c in range(cores) if ranked[c]] or [0]
        spot = rng.choice([bank.hold_total + rng.randrange(0, (bank.total >> 2) + 1),
                           bank.hold_total - rng.randrange(0, saving + 1),
                           bank.hold_total - saving - rng.randrange(1, 1 << 20),
                           bank.hold_total - saving,
                           bank.hold_total - rng.choice(keys),
                           bank.hold_total - rng.choice(keys) - 1])
        grant = floor_total + spot
    else:
        grant = floor_total + (bank.total * rng.randrange(0, 1300)) // 1000
    grant = min(max(grant, 0), BUDGET_MAX)

    rail_budget = []
    for r in range(rails):
        rail_total = sum(h[r * per_rail:(r + 1) * per_rail])
        pick = rng.random()
        if pick < 0.1:
            value = rng.randrange(0, floor_rail[r] + 1)
        elif pick < 0.2:
            value = BUDGET_MAX
        else:
            value = floor_rail[r] + (rail_total * rng.randrange(0, 1300)) // 1000
        rail_budget.append(min(value, BUDGET_MAX))

    case = {"policy": policy, "count": count, "bank": bank, "act": act, "fp": fp,
            "F": floor_total, "FR": floor_rail, "G": grant, "RB": rail_budget,
            "R": grant - floor_total,
            "Q": [rail_budget[r] - floor_rail[r] for r in range(rails)]}

    # Thermal budgets, some of them equal to a limit to exercise ties
    case["tb"] = [0] * cores
    limits = expected(case, cores, rails, Stats())[5]
    tb = []
    for c in range(cores):
        pick = rng.random()
        if pick < 0.15:
            tb.append(min(fp[c] + limits[0][c], POWER_MAX))
        elif pick < 0.3:
            tb.append(min(fp[c] + limits[1][c], POWER_MAX))
        elif pick < 0.4:
            tb.append(rng.randrange(0, fp[c] + 1))
        elif pick < 0.5:
            tb.append(POWER_MAX)
        else:
            tb.append(min(POWER_MAX, fp[c] + rng.randrange(0, (h[c] + 2) * 2)))
    case["tb"] = tb

    # Put Power and Gradient at the band's edges, with every budget open or
    # with one rail or one thermal budget cut below its held price
    if policy in (POWER, GRADIENT) and rng.random() < 0.4 and bank.mc < POWER_MAX:
        spot = bank.hold_total + bank.mc - rng.choice([1, 1, 0, bank.mc // 2 + 1])
        case["G"] = min(floor_total + spot, BUDGET_MAX)
        case["R"] = case["G"] - floor_total
        case["RB"] = [BUDGET_MAX] * rails
        case["tb"] = [POWER_MAX] * cores
        pick = rng.random()
        if pick < 0.25:
            r = rng.randrange(rails)
            case["RB"][r] = pos(floor_rail[r] + bank.hr[r] - 1)
        elif pick < 0.5:
            held = [c for c in range(cores) if bank.hh[c]]
            if held:
                c = rng.choice(held)
                case["tb"][c] = min(POWER_MAX, pos(fp[c] + bank.hh[c] - 1))
        elif pick < 0.7:
            # Leave one rail's remainder at its held sum, below its demands
            r = rng.randrange(rails)
            case["RB"][r] = min(floor_rail[r] + bank.hr[r], BUDGET_MAX)
        case["Q"] = [case["RB"][r] - floor_rail[r] for r in range(rails)]
    return case


def zero_case(cores, rails, policy, grant):
    """Capture with the bank of reset, every value zero."""
    zeros = [0] * cores
    bank = Bank(cores, rails, zeros, zeros, zeros, zeros, zeros, zeros, zeros, zeros, zeros,
                cheap=0)
    return {"policy": policy, "count": 5, "bank": bank, "act": [True] * cores,
            "fp": [1000] * cores, "tb": [POWER_MAX] * cores, "F": 1000 * cores,
            "FR": [1000 * (cores // rails)] * rails, "G": grant,
            "RB": [BUDGET_MAX] * rails, "R": grant - 1000 * cores,
            "Q": [BUDGET_MAX - 1000 * (cores // rails)] * rails}


def cut_case(rng, cores, rails, policy, count, edge):
    """Power or Gradient cut with open rail and thermal budgets, so that the
    package share binds every core. The excess of the held prices over the
    remainder is the second ranked core's cut key ("kept"), one code above
    it ("cut"), inside the ranked savings ("partial"), all of them ("all"),
    or one code more ("fallback")."""
    per_rail = cores // rails
    h = [rng.randrange(1 << 18, 1 << 20) for _ in range(cores)]
    hh = [rng.randrange(v // 2, v) for v in h]
    hu = [min(POWER_MAX, v + rng.randrange(1, 1 << 16)) for v in hh]
    hd = [v - rng.randrange(1, v // 4) for v in hh]
    pw = [rng.randrange(0, 1 << 24) for _ in range(cores)]
    gr = [pw[c] - rng.randrange(0, 1 << 24) for c in range(cores)]
    every = [True] * cores
    bank = Bank(cores, rails, h, hh, hu, hd, [0] * cores, pw, gr, every, every)
    fp = [rng.randrange(1 << 12, 1 << 16) for _ in range(cores)]

    # Order the ranked cores from the top of the cut order down
    ranked, _, cut_key = cut_cores(dict(policy=policy, count=count, bank=bank, R=0), cores)
    order = sorted((c for c in range(cores) if ranked[c]), key=lambda c: cut_key[c])
    total = sum(bank.sv[c] for c in order)
    excess = {"kept": cut_key[order[1]], "cut": cut_key[order[1]] + 1,
              "partial": cut_key[order[len(order) // 2]] + 1,
              "all": total, "fallback": total + 1}[edge]

    floor_total = sum(fp)
    floor_rail = [sum(fp[r * per_rail:(r + 1) * per_rail]) for r in range(rails)]
    grant = floor_total + bank.hold_total - excess
    return {"policy": policy, "count": count, "bank": bank, "act": every, "fp": fp,
            "tb": [POWER_MAX] * cores, "F": floor_total, "FR": floor_rail, "G": grant,
            "RB": [BUDGET_MAX] * rails, "R": grant - floor_total,
            "Q": [BUDGET_MAX - floor_rail[r] for r in range(rails)]}


def present_shares(case, cores):
    """Whether Power and Gradient take their shares from the present levels:
    the raise, the band and the cut, not the fallback to equal share."""
    bank, policy, rem = case["bank"], case["policy"], case["R"]
    if policy not in (POWER, GRADIENT):
        return False
    if bank.hold_total <= rem:
        return True
    _, cut, _ = cut_cores(case, cores)
    saving = sum(bank.sv[c] for c in range(cores) if cut[c])
    return bank.hold_total - saving <= rem


def write_case(out, case, cores, rails, stats):
    budget, binding, pkg_floored, rail_floored, thermal_floored, _ = \
        expected(case, cores, rails, stats)
    bank = case["bank"]
    out.write(f"{case['policy']:x} {case['count']:x} {case['G']:x} {case['F']:x} "
              f"{bank.total:x} {bank.hold_total:x} {bank.y:x} {bank.n:x} "
              f"{int(pkg_floored):x} {bank.mc:x} {int(present_shares(case, cores)):x}\n")
    for c in range(cores):
        fields = [int(case["act"][c]), case["fp"][c], case["tb"][c], bank.h[c], bank.hh[c],
                  bank.hu[c], bank.sv[c], bank.cl[c], bank.ek[c], bank.qk[c], bank.rk[c],
                  bank.uk[c], bank.gk[c], bank.vq[c], bank.vh[c], bank.np[c], bank.nq[c],
                  bank.ng[c], bank.nh[c],
                  int(bank.ua[c]), int(bank.da[c]), budget[c], binding[c],
                  int(thermal_floored[c])]
        out.write(" ".join(f"{value:x}" for value in fields) + "\n")
    for r in range(rails):
        out.write(f"{case['RB'][r]:x} {case['FR'][r]:x} {int(rail_floored[r]):x} "
                  f"{bank.hr[r]:x}\n")


REQUIRED = [
    "equal: some cores below the water level", "equal: every active core served",
    "priority: later classes left out", "priority: partial class",
    "demand: remainder below the total demand", "demand: remainder covers the total demand",
    "power/gradient: raise of some cores", "power/gradient: raise of no cores",
    "power/gradient: cut", "power/gradient: cut falls back to equal share",
    "power/gradient: cut of fewer cores than ranked",
    "power/gradient: cut of every ranked core",
    "power/gradient: cut covers the excess exactly",
    "power/gradient: cut key at the excess, core kept",
    "power/gradient: cut key one code below the excess, core cut",
    "power/gradient: band holds", "power/gradient: band stops a raise",
    "power/gradient: band ended by a rail",
    "power/gradient: band ended by a thermal budget",
    "power/gradient: unspent grant at the cheapest raise",
    "power/gradient: band holds shares above a rail's water level",
    "binding package", "binding rail", "binding thermal",
    "binding tie won by thermal", "binding tie won by rail",
    "package floored", "rail floored", "thermal floored",
]


def build_vectors(name, folder):
    cores, rails = BUILDS[name]
    rng = random.Random(f"alloc_share_{name}")
    stats = Stats()
    path = folder / f"{name}.vec"
    cases = []

    # Directed cases: the reset bank under every policy, floored and not
    for policy in range(6):
        cases.append(zero_case(cores, rails, policy, 1000 * cores + 12345))
        cases.append(zero_case(cores, rails, policy, 1000 * cores - 1))

    # Directed cuts of Power and Gradient, with the excess at the edges of the cut
    for policy in (POWER, GRADIENT):
        for count in (3, cores // 2):
            for edge in ("kept", "cut", "partial", "all", "fallback"):
                cases.append(cut_case(rng, cores, rails, policy, count, edge))

    # Random cases over every policy and demand shape
    shapes = ["spread", "small", "ties", "sparse", "max", "zero"]
    for index in range(VECTORS[name]):
        policy = index % 6
        shape = shapes[(index // 6) % len(shapes)] if index % 17 else "spread"
        cases.append(make_case(rng, cores, rails, policy, shape))

    with open(path, "w") as out:
        out.write(f"{len(cases):x}\n")
        for index, case in enumerate(cases):
            write_case(out, case, cores, rails, stats)
            if (index + 1) % 200 == 0:
                print(f"{name}: {index + 1} of {len(cases)} cases written", flush=True)
    print(f"{name}: {len(cases)} cases in {path}")
    for key in sorted(stats.seen):
        print(f"  {stats.seen[key]:6d}  {key}")
    missing = [key for key in REQUIRED if key not in stats.seen]
    for key in missing:
        print(f"{name}: no case reached '{key}'")
    return not missing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path,
                        default=Path(os.environ.get("MSK_BUILD_DIR", "build/test")))
    options = parser.parse_args()
    folder = options.build_dir / "alloc_share"
    folder.mkdir(parents=True, exist_ok=True)
    ok = True
    try:
        for name in BUILDS:
            ok = build_vectors(name, folder) and ok
    except AssertionError as error:
        print(f"rule broken: {error}")
        ok = False
    print("TEST PASSED" if ok else "TEST FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
