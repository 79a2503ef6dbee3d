#!/usr/bin/env python3
"""Budget allocator reference model and test-case writer."""

import os
import sys

import numpy as np

LEVELS = 16
PER_RAIL = 8
LEAK_POINTS = 9
POWER_MAX = (1 << 24) - 1
RAIL_CURRENT_MAX = (1 << 27) - 1
LIMIT_NONE, LIMIT_PACKAGE, LIMIT_RAIL, LIMIT_THERMAL, LIMIT_FLOOR = range(5)

FILL_ROUNDS = 2

BUILDS = {"large": (64, 8), "small": (16, 2)}


def sat(value, bits):
    return min(value, (1 << bits) - 1)


class Tables:
    """Grant-independent tables of one commit."""

    def __init__(self, case):
        self.freq = case["freq"]
        self.grid = case["grid"]
        self.scale = []
        self.vi = []
        self.vf = []
        for code in case["vmin"]:
            v = (code * 200) & 0xFFFF
            self.scale.append((v * v) >> 16)
            vl = min(max(v, 0x4000), 0xBFFF) - 0x4000
            self.vi.append(vl >> 12)
            self.vf.append(vl & 0xFFF)
        self.act = []
        for c, activity in enumerate(case["activity"]):
            if case["gated"][c] or activity < case["min_activity"]:
                self.act.append(case["wake_activity"])
            else:
                inv = case["finv"][case["level"][c]]
                self.act.append(sat((activity * inv) >> 15, 24))

    def price(self, core, level, vlevel, temp):
        fs = (self.freq[level] * self.scale[vlevel]) >> 14
        dyn = (self.act[core] * fs) >> 12
        vi, vf = self.vi[vlevel], self.vf[vlevel]
        ti, tf = temp >> 7, temp & 0x7F
        row0 = vi * LEAK_POINTS + ti
        row1 = row0 + LEAK_POINTS
        l00, l01 = self.grid[row0], self.grid[row0 + 1]
        l10, l11 = self.grid[row1], self.grid[row1 + 1]
        la = l00 + (((l10 - l00) * vf) >> 12)
        lb = l01 + (((l11 - l01) * vf) >> 12)
        lvt = la + (((lb - la) * tf) >> 7)
        return min(dyn + (lvt << 4), POWER_MAX)


def recip(count):
    return 0 if count == 0 else (1 << 17) // count


def share(remainder, count):
    return (remainder * recip(count)) >> 17


def search(start, high, fits, stride_list=(4, 1)):
    lo = start
    for stride in stride_list:
        best = lo
        for j in (1, 2, 3):
            cand = lo + stride * j
            if cand <= high and fits(cand):
                best = cand
        lo = best
    return lo


def fill_round(level, klevel, ceil, thermal, rail_budget, grant, rot, cores, rails, price):
    """Run one fill round; return the new and old prices, levels and rail levels."""
    rail_of = [c // PER_RAIL for c in range(cores)]
    top = LEVELS - 1
    p = [price(c, level[c], klevel[rail_of[c]]) for c in range(cores)]
    pu = []
    pv = []
    for c in range(cores):
        k = klevel[rail_of[c]]
        raised = min(level[c] + 1, top)
        pu.append(price(c, raised, max(raised, k)))
        pv.append(price(c, level[c], min(k + 1, top)))
    du = [max(pu[c] - p[c], 0) for c in range(cores)]
    dv = [max(pv[c] - p[c], 0) for c in range(cores)]
    lift_cost = [sum(dv[r * PER_RAIL:(r + 1) * PER_RAIL]) for r in range(rails)]
    lift = [level[c] == klevel[rail_of[c]] for c in range(cores)]
    up = [level[c] < ceil[c] and pu[c] <= thermal[c] for c in range(cores)]
    free = [any(up[c] and not lift[c] for c in range(r * PER_RAIL, (r + 1) * PER_RAIL))
            for r in range(rails)]
    volt_ok = [all(pv[c] <= thermal[c] for c in range(r * PER_RAIL, (r + 1) * PER_RAIL))
               for r in range(rails)]
    eligible = [up[c] and (not lift[c] or (volt_ok[rail_of[c]] and not free[rail_of[c]]))
                for c in range(cores)]
    delta = [du[c] + lift_cost[rail_of[c]] - dv[c] if lift[c] else du[c] for c in range(cores)]
    rail_slack = [rail_budget[r] - sum(p[r * PER_RAIL:(r + 1) * PER_RAIL]) for r in range(rails)]
    pkg_slack = grant - sum(p)

    rail_ok = [False] * cores
    for r in range(rails):
        run = 0
        lifts = 0
        for i in range(PER_RAIL):
            c = r * PER_RAIL + (rot + i) % PER_RAIL
            if eligible[c]:
                run += delta[c]
                lifts += int(lift[c])
                rail_ok[c] = run <= rail_slack[r] and (not lift[c] or lifts == 1)
    accept = [False] * cores
    run = 0
    for i in range(cores):
        c = (rot + i) % cores
        if rail_ok[c]:
            run += delta[c]
            accept[c] = run <= pkg_slack

    lifted = [any(accept[c] and lift[c] for c in range(r * PER_RAIL, (r + 1) * PER_RAIL))
              for r in range(rails)]
    new_price = [pu[c] if accept[c] else pv[c] if lifted[rail_of[c]] else p[c]
                 for c in range(cores)]
    new_level = [level[c] + int(accept[c]) for c in range(cores)]
    new_klevel = [klevel[r] + int(lifted[r]) for r in range(rails)]
    return new_price, p, new_level, new_klevel


def allocate(case, tables, temps, rot, cores, rails):
    """Return the targets, budgets, reasons and flags of one allocation."""
    log_cores = cores.bit_length() - 1
    grant = case["grant"]
    rail_budget = case["rail_budget"]
    thermal = case["thermal_budget"]
    rail_of = [c // PER_RAIL for c in range(cores)]

    ceil = [min(case["sw_ceiling"][c], case["thermal_cap"][c],
                case["droop_cap"][c], case["idle_cap"][c]) for c in range(cores)]
    floor = [min(case["sw_floor"][c], ceil[c]) for c in range(cores)]
    fault = [case["ceiling"][c] if case["core_fault"][c] or
             case["rail_fault"][rail_of[c]] else 0 for c in range(cores)]
    kfloor = [max(max(floor[c], fault[c]) for c in range(r * PER_RAIL, (r + 1) * PER_RAIL))
              for r in range(rails)]
    active = [ceil[c] > floor[c] for c in range(cores)]

    def price(c, level, vlevel):
        return tables.price(c, level, vlevel, temps[c])

    # Floor prices and shares
    fp = [price(c, floor[c], kfloor[rail_of[c]]) for c in range(cores)]
    total_fp = sum(fp)
    rail_fp = [sum(fp[r * PER_RAIL:(r + 1) * PER_RAIL]) for r in range(rails)]
    count = sum(active)
    rail_count = [sum(active[r * PER_RAIL:(r + 1) * PER_RAIL]) for r in range(rails)]
    pkg_floored = total_fp > grant
    rail_floored = [rail_fp[r] > rail_budget[r] for r in range(rails)]
    thermal_floored = [fp[c] > thermal[c] for c in range(cores)]
    pkg_share = 0 if pkg_floored else share(grant - total_fp, count)
    rail_share = [0 if rail_floored[r] else share(rail_budget[r] - rail_fp[r], rail_count[r])
                  for r in range(rails)]

    budget = []
    binding = []
    for c in range(cores):
        r = rail_of[c]
        if pkg_floored:
            lp = min(fp[c], grant >> log_cores)
        else:
            lp = fp[c] + (pkg_share if active[c] else 0)
        if rail_floored[r]:
            lr = min(fp[c], rail_budget[r] >> 3)
        else:
            lr = fp[c] + (rail_share[r] if active[c] else 0)
        lp, lr = min(lp, POWER_MAX), min(lr, POWER_MAX)
        tb = thermal[c]
        if tb <= lr and tb <= lp:
            budget.append(tb)
            binding.append(LIMIT_THERMAL)
        elif lr <= lp:
            budget.append(lr)
            binding.append(LIMIT_RAIL)
        else:
            budget.append(lp)
            binding.append(LIMIT_PACKAGE)

    # Own voltage, rail voltage, rail level
    own = [search(floor[c], ceil[c],
                  lambda l, c=c: price(c, l, max(l, kfloor[rail_of[c]])) <= budget[c])
           for c in range(cores)]
    krail = [max([kfloor[r]] + own[r * PER_RAIL:(r + 1) * PER_RAIL]) for r in range(rails)]
    level = [search(floor[c], min(ceil[c], krail[rail_of[c]]),
                    lambda l, c=c: price(c, l, krail[rail_of[c]]) <= budget[c])
             for c in range(cores)]

    # Fill rounds
    klevel = list(krail)
    start_price = None
    for _ in range(FILL_ROUNDS):
        pf, old_price, level, klevel = fill_round(level, klevel, ceil, thermal, rail_budget,
                                                  grant, rot, cores, rails, price)
        if start_price is None:
            start_price = old_price
    final_level = level

    # Budgets through the guard
    w = [min(pf[c], min(budget[c] + max(pf[c] - start_price[c], 0), POWER_MAX), thermal[c])
         for c in range(cores)]
    fallback = [min(thermal[c], grant >> log_cores, rail_budget[rail_of[c]] >> 3)
                for c in range(cores)]
    pkg_ok = sum(w) <= grant
    out_budget = []
    for c in range(cores):
        r = rail_of[c]
        rail_fit = sum(w[r * PER_RAIL:(r + 1) * PER_RAIL]) <= rail_budget[r]
        out_budget.append(w[c] if pkg_ok and rail_fit else min(w[c], fallback[c]))

    reason = []
    for c in range(cores):
        if final_level[c] == ceil[c]:
            reason.append(LIMIT_NONE)
        elif final_level[c] == floor[c] and pf[c] > budget[c]:
            reason.append(LIMIT_FLOOR)
        else:
            reason.append(binding[c])
    at_ceiling = [final_level[c] == ceil[c] for c in range(cores)]
    return {
        "level": final_level,
        "budget": out_budget,
        "reason": reason,
        "pkg_floored": int(pkg_floored),
        "rail_floored": [int(x) for x in rail_floored],
        "thermal_floored": [int(x) for x in thermal_floored],
        "pkg_saturated": int(all(at_ceiling) and sum(pf) <= grant),
        "rail_saturated": [int(all(at_ceiling[r * PER_RAIL:(r + 1) * PER_RAIL]) and
                               sum(pf[r * PER_RAIL:(r + 1) * PER_RAIL]) <= rail_budget[r])
                           for r in range(rails)],
        "thermal_saturated": [int(at_ceiling[c] and pf[c] <= thermal[c]) for c in range(cores)],
        "price": pf,
        "rail_floor_price": rail_fp,
        "floor": floor,
        "ceil": ceil,
    }


def predict(case, tables, temps, cores, rails):
    """Return the package and rail predictor deltas."""
    window = case["level"]
    committed = [case["ceiling"][c] if case["core_fault"][c] or case["rail_fault"][c // PER_RAIL]
                 else case["committed"][c] for c in range(cores)]
    pkg = 0
    rail_amps = []
    for r in range(rails):
        span = range(r * PER_RAIL, (r + 1) * PER_RAIL)
        kw = max(window[c] for c in span)
        kc = max(committed[c] for c in span)
        diff = sum(tables.price(c, committed[c], kc, temps[c]) -
                   tables.price(c, window[c], kw, temps[c]) for c in span)
        pkg += diff
        amps = min((abs(diff) * case["rail_recip"][r]) >> 20, RAIL_CURRENT_MAX)
        rail_amps.append(-amps if diff < 0 else amps)
    return pkg, rail_amps


# ----------------------------------------------------------------------------
# Test cases
# ----------------------------------------------------------------------------

def base_config(rng, cores, rails):
    freq = [int(round((1.0 + 0.9 * l) * 4096)) for l in range(LEVELS)]
    finv = [min(int(round(32768 * 4096 / f)), 0xFFFF) for f in freq]
    vmin = [110 + 6 * l for l in range(LEVELS)]
    grid = [int(round(0.05 * (1 + 0.3 * k) * (1 + 0.15 * m) * 4096))
            for k in range(LEAK_POINTS) for m in range(LEAK_POINTS)]
    return {
        "mode": 0,
        "grant_delay": 600,
        "check_pred": 1,
        "wake_activity": 15000,
        "min_activity": 2000,
        "freq": freq,
        "finv": finv,
        "grid": grid,
        "vmin": vmin,
        "sw_floor": [2] * cores,
        "sw_ceiling": [15] * cores,
        "activity": [int(x) for x in rng.integers(60000, 140000, cores)],
        "level": [8] * cores,
        "gated": [0] * cores,
        "rail_recip": [int(41943040000 // (158 * 200))] * rails,
        "temp": [int(x) for x in rng.integers(300, 520, cores)],
        "thermal_cap": [15] * cores,
        "droop_cap": [15] * cores,
        "idle_cap": [15] * cores,
        "grant": int(2.0 * cores * 65536),
        "rail_budget": [int(2.6 * PER_RAIL * 65536)] * rails,
        "thermal_budget": [int(3.5 * 65536)] * cores,
        "committed": [8] * cores,
        "ceiling": [8] * cores,
        "core_fault": [0] * cores,
        "rail_fault": [0] * rails,
    }


def make_cases(cores, rails, seed):
    rng = np.random.default_rng(seed)
    cases = []

    def add(name, **changes):
        case = base_config(rng, cores, rails)
        case.update(changes)
        case["name"] = name
        cases.append(case)

    add("equal_activity", activity=[100000] * cores)
    add("unequal_activity")
    add("cap_below_floor_sum", grant=int(0.2 * cores * 65536))
    add("rail_below_floor", rail_budget=[int(0.5 * 65536)] + [int(2.6 * PER_RAIL * 65536)] * (rails - 1))
    tb = [int(3.5 * 65536)] * cores
    tb[3] = int(0.1 * 65536)
    add("thermal_below_floor", thermal_budget=tb)
    gated = [1 if c % 4 == 0 else 0 for c in range(cores)]
    act = [500 if c % 4 == 1 else int(x) for c, x in enumerate(rng.integers(60000, 140000, cores))]
    add("idle_wake_activity", gated=gated, activity=act)
    fault = [0] * cores
    fault[1] = 1
    ceiling = [8] * cores
    ceiling[1] = 15
    committed = [6] * cores
    committed[1] = 4
    rail_fault = [0] * rails
    rail_fault[rails - 1] = 1
    ceiling[cores - 1] = 12
    add("faulted_predictor", core_fault=fault, ceiling=ceiling, committed=committed,
        rail_fault=rail_fault)
    act = [8000] * cores
    for r in range(rails):
        act[r * PER_RAIL] = 200000
    add("mixed_rail", activity=act)
    add("caps_and_floors",
        thermal_cap=[int(x) for x in rng.integers(3, 16, cores)],
        droop_cap=[int(x) for x in rng.integers(5, 16, cores)],
        sw_floor=[int(x) for x in rng.integers(0, 9, cores)],
        sw_ceiling=[int(x) for x in rng.integers(6, 16, cores)])
    add("ample_grant", grant=int(20 * cores * 65536), rail_budget=[(1 << 30) - 1] * rails,
        thermal_budget=[POWER_MAX] * cores)
    # Equal cores at level 8 on a grant of 32.56 W per 16 cores
    add("granularity", activity=[126000] * cores, grant=int(32.56 / 16 * cores * 65536),
        rail_budget=[(1 << 30) - 1] * rails, thermal_budget=[POWER_MAX] * cores,
        temp=[400] * cores)
    for i in range(6):
        add("random_%d" % i,
            activity=[int(x) for x in rng.integers(0, 250000, cores)],
            level=[int(x) for x in rng.integers(0, 16, cores)],
            gated=[int(x) for x in rng.integers(0, 2, cores) * (rng.random(cores) < 0.2)],
            grant=int(rng.uniform(0.3, 3.0) * cores * 65536),
            rail_budget=[int(rng.uniform(0.3, 3.5) * PER_RAIL * 65536) for _ in range(rails)],
            thermal_budget=[int(x) for x in rng.integers(20000, 300000, cores)],
            thermal_cap=[int(x) for x in rng.integers(0, 16, cores)],
            sw_floor=[int(x) for x in rng.integers(0, 6, cores)],
            committed=[int(x) for x in rng.integers(0, 16, cores)],
            temp=[int(x) for x in rng.integers(0, 1024, cores)],
            rail_recip=[int(x) for x in rng.integers(800000, 1900000, rails)])
    # Capping results that meet the commit work at different points
    for i, delay in enumerate((0, 5, 14, 20, 30, 45)):
        add("overlap_%d" % i, mode=1, grant_delay=delay, check_pred=0)

    # Set each rail budget exactly at its floor sum, which is not floored
    add("rail_at_floor", sw_floor=[int(x) for x in rng.integers(3, 9, cores)],
        rail_budget=[(1 << 30) - 1] * rails)
    probe = allocate(cases[-1], Tables(cases[-1]), cases[-1]["temp"], 0, cores, rails)
    cases[-1]["rail_budget"] = list(probe["rail_floor_price"])
    return cases


FIELDS = [("wake_activity", 0), ("min_activity", 0), ("freq", LEVELS), ("finv", LEVELS),
          ("grid", LEAK_POINTS * LEAK_POINTS), ("vmin", LEVELS), ("sw_floor", "C"),
          ("sw_ceiling", "C"), ("activity", "C"), ("level", "C"), ("gated", "C"),
          ("rail_recip", "R"), ("temp", "C"), ("thermal_cap", "C"), ("droop_cap", "C"),
          ("idle_cap", "C"), ("grant", 0), ("rail_budget", "R"), ("thermal_budget", "C"),
          ("committed", "C"), ("ceiling", "C"), ("core_fault", "C"), ("rail_fault", "R")]


def write_build(build, out_dir, seed):
    cores, rails = BUILDS[build]
    cases = make_cases(cores, rails, seed)
    temps = [0] * cores
    rot = 0
    stim_lines = [str(len(cases))]
    exp_lines = []
    for index, case in enumerate(cases):
        tables = Tables(case)
        pred = predict(case, tables, temps, cores, rails)
        result = allocate(case, tables, case["temp"], rot, cores, rails)
        temps = list(case["temp"])
        rot = (rot + 1) % cores
        values = [index, case["mode"], case["grant_delay"], case["check_pred"]]
        for name, _ in FIELDS:
            item = case[name]
            values.extend(item if isinstance(item, list) else [item])
        stim_lines.append(" ".join(str(v) for v in values))
        out = [index] + result["level"] + result["budget"] + result["reason"]
        out += [result["pkg_floored"]] + result["rail_floored"] + result["thermal_floored"]
        out += [result["pkg_saturated"]] + result["rail_saturated"] + result["thermal_saturated"]
        out += [pred[0]] + pred[1]
        exp_lines.append(" ".join(str(v) for v in out))
        grant_w = case["grant"] / 65536.0
        spent = sum(result["price"]) / 65536.0
        print("%s %-20s grant %8.3f W  priced %8.3f W  (%+.2f%%)  pkg_floored %d"
              % (build, case["name"], grant_w, spent, 100.0 * (spent - grant_w) / grant_w,
                 result["pkg_floored"]))
    with open(os.path.join(out_dir, "alloc_%s_stim.txt" % build), "w") as handle:
        handle.write("\n".join(stim_lines) + "\n")
    with open(os.path.join(out_dir, "alloc_%s_exp.txt" % build), "w") as handle:
        handle.write("\n".join(exp_lines) + "\n")


def main():
    out_dir = os.environ.get("MSK_BUILD_DIR", "build/test")
    os.makedirs(out_dir, exist_ok=True)
    for build in BUILDS:
        print("writing allocator cases for the %s build" % build)
        write_build(build, out_dir, seed=20 + len(build))
    print("allocator cases written to %s" % out_dir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
