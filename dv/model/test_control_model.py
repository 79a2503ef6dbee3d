#!/usr/bin/env python3
"""Control-path model checks"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import msk_control_model as cm  # noqa: E402
from dv.model import msk_est_model as em  # noqa: E402

failures = []

NUM_CORES = 16
NUM_RAILS = 2
TEMP = 512
LARGE = 1 << 24


def check(name, condition, detail=""):
    """Record and print one check."""
    status = "ok" if condition else "FAILED"
    print(f"test_control_model: {name}: {status} {detail}")
    if not condition:
        failures.append(name)


def config(floor=0):
    """Tables of the unit cases: 1.0 + 0.9 l clocks, 0.5 V + 20 mV per
    level, leakage rising with voltage and temperature."""
    values = dict(
        level_freq=[4096 + 3686 * level for level in range(16)],
        leak_grid=[40 + 24 * k + 6 * m for k in range(9) for m in range(9)],
        op_vmin=[100 + 4 * level for level in range(16)],
        wake_activity=0x2000, min_activity=0x10,
        sw_floor=[floor] * NUM_CORES, sw_ceiling=[15] * NUM_CORES)
    return cm.AllocConfig(**values)


def opstate(levels):
    """Sequencer state with every core committed at its level."""
    return {"committed": list(levels), "ceiling": list(levels),
            "core_fault": [False] * NUM_CORES,
            "rail_fault": [False] * NUM_RAILS}


def no_caps():
    return ([15] * NUM_CORES, [15] * NUM_CORES, [15] * NUM_CORES)


def bank_for(cfg, activity, levels, classes=None, temp=None, power=None,
             previous=None):
    """Demand bank of committed levels, priced with the allocation's limits."""
    temp = temp or [TEMP] * NUM_CORES
    limits = cm.core_limits(cfg, no_caps(), opstate(levels), NUM_CORES)
    entries = cm.demand_pass(cfg, activity, temp, limits, opstate(levels),
                             power or [0] * NUM_CORES,
                             previous or [0] * NUM_CORES,
                             classes or [0] * NUM_CORES)
    return cm.demand_scan(entries)


def run(cfg, activity, levels, grant, rail_budget=None, thermal=None,
        policy=cm.POLICY_EQUAL, count=2, classes=None, bank=None):
    """One allocation on committed levels."""
    if bank is None:
        bank = bank_for(cfg, activity, levels, classes)
    return cm.allocate(
        cfg, activity, [TEMP] * NUM_CORES, no_caps(), opstate(levels), grant,
        rail_budget or [LARGE] * NUM_RAILS, thermal or [LARGE] * NUM_CORES,
        0, bank=bank, policy=policy, count=count)


def floor_sum(cfg, activity):
    """Sum of the floor prices at level 0."""
    pricer = cm.Pricer(cfg)
    return sum(pricer.price(a, TEMP, 0, 0) for a in activity)


def fits(result, grant, rail_budget, thermal):
    """The allocation's price fits every scope that is not floored."""
    faults = []
    if result["pkg_priced"] > grant and not result["pkg_floored"]:
        faults.append("package")
    for r in range(NUM_RAILS):
        if result["rail_priced"][r] > rail_budget[r] and \
                not result["rail_floored"][r]:
            faults.append(f"rail {r}")
    for c in range(NUM_CORES):
        if result["price"][c] > thermal[c] and not result["thermal_floored"][c]:
            faults.append(f"core {c}")
    return faults


def test_priority_lift():
    """RA-1 and DR-17: one class-0 core per rail lifts its rail while the
    others stay at their floors; the floor cores are priced at the lifted
    voltage, the price fits the grant and no flag is raised."""
    cfg = config()
    activity = [0x9000] * NUM_CORES
    classes = [0 if c % 8 == 0 else 1 for c in range(NUM_CORES)]
    levels = [0] * NUM_CORES
    bank = bank_for(cfg, activity, levels, classes)
    floors = floor_sum(cfg, activity)
    demand = sum(bank["demand"][c] for c in range(NUM_CORES)
                 if classes[c] == 0)
    grant = floors + demand + 2000
    result = run(cfg, activity, levels, grant, policy=cm.POLICY_PRIORITY,
                 classes=classes, bank=bank)
    over = [c for c in range(NUM_CORES) if classes[c] == 1
            and result["level"][c] == 0
            and result["price"][c] > result["core_budget"][c]]
    check("lift: price fits the grant",
          result["pkg_priced"] <= grant,
          f"({result['pkg_priced'] / 65536:.3f} W of "
          f"{grant / 65536:.3f} W)")
    check("lift: a floor core priced above its own budget", bool(over),
          f"({len(over)} cores at their floor)")
    check("lift: a floor core at the lifted voltage has reason LIMIT_FLOOR",
          all(result["reason"][c] == cm.LIMIT_FLOOR for c in over))
    check("lift: no floored flag", not result["pkg_floored"]
          and not any(result["rail_floored"])
          and not any(result["thermal_floored"]))
    check("lift: the class-0 cores lift their rails",
          all(v > 0 for v in result["rail_voltage"]),
          f"(rail levels {result['rail_voltage']})")

    # A grant below the floor sum at the floors' own voltage floors
    result = run(cfg, activity, levels, floors - 1,
                 policy=cm.POLICY_PRIORITY, classes=classes, bank=bank)
    check("floor: a grant below the floor sum raises pkg_floored",
          result["pkg_floored"])
    result = run(cfg, activity, levels, floors, policy=cm.POLICY_PRIORITY,
                 classes=classes, bank=bank)
    check("floor: a grant equal to the floor sum does not",
          not result["pkg_floored"])


def test_unspent_lift():
    """One active core per rail with the others held at level 0: the
    demand of the active core carries no lift of the others, so the rail
    reaches the active core's ceiling only with the unspent part A[r]."""
    cfg = config()
    cfg.sw_ceiling = [15 if c % 8 == 0 else 0 for c in range(NUM_CORES)]
    activity = [0x6000] * NUM_CORES
    levels = [0] * NUM_CORES
    grant = 60 << 16
    result = run(cfg, activity, levels, grant)
    check("unspent: the active cores take their ceiling and lift the rail",
          result["rail_voltage"] == [15, 15]
          and result["level"][0] == 15 and result["level"][8] == 15,
          f"(rail levels {result['rail_voltage']}, extra "
          f"{[e / 65536 for e in result['rail_extra']]} W)")
    check("unspent: the price fits the grant", result["pkg_priced"] <= grant)


def test_hot_core():
    """A thermally floored core does not hold its rail at the floors'
    voltage: the other cores of the rail still lift it."""
    cfg = config()
    activity = [0x6000] * NUM_CORES
    levels = [0] * NUM_CORES
    thermal = [LARGE] * NUM_CORES
    thermal[3] = 1
    result = run(cfg, activity, levels, 40 << 16, thermal=thermal)
    check("hot core: flagged", result["thermal_floored"][3]
          and result["level"][3] == 0)
    check("hot core: its rail still lifts", result["rail_voltage"][0] > 0
          and max(result["level"][0:8]) > 0,
          f"(rail levels {result['rail_voltage']})")
    check("hot core: the price fits the grant",
          result["pkg_priced"] <= 40 << 16)


def held_case():
    """Power policy on held levels: core 0 one level below the others, so
    its raise lifts no rail."""
    cfg = config()
    activity = [0x6000] * NUM_CORES
    levels = [8] * NUM_CORES
    levels[0] = 7
    bank = bank_for(cfg, activity, levels)
    return cfg, activity, levels, bank


def test_band():
    """DR-15 and DR-16: the band's edges and a budget cut inside it."""
    cfg, activity, levels, bank = held_case()
    floors = floor_sum(cfg, activity)
    held = bank["hold_total"]
    cheapest = bank["cheapest_raise"]
    check("band: the cheapest raise is core 0's", cheapest == max(
        bank["raise"][0] - bank["hold"][0], 0), f"({cheapest} codes)")
    for policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT):
        name = "power" if policy == cm.POLICY_POWER else "gradient"
        inside = floors + held + cheapest - 1
        result = run(cfg, activity, levels, inside, policy=policy, bank=bank)
        check(f"band {name}: one code inside holds every share",
              result["band"] and result["share"] == bank["hold"])
        edge = floors + held + cheapest
        result = run(cfg, activity, levels, edge, policy=policy, bank=bank)
        check(f"band {name}: at the cheapest raise a core is raised",
              not result["band"] and any(
                  s > h for s, h in zip(result["share"], bank["hold"])))

        # A rail budget cut below the rail's held price ends the band
        rail_floor = floors // NUM_RAILS
        rails = [rail_floor + bank["rail_hold"][0] - 5000, LARGE]
        result = run(cfg, activity, levels, inside, rail_budget=rails,
                     policy=policy, bank=bank)
        check(f"band {name}: a rail cut moves a core of the rail",
              not result["band"] and any(
                  result["level"][c] < levels[c] for c in range(8)),
              f"(levels {result['level'][:8]})")
        check(f"band {name}: the rail cut's price fits",
              not fits(result, inside, rails, [LARGE] * NUM_CORES))

        # A thermal budget 30 % below core 3's held price ends the band
        pricer = cm.Pricer(cfg)
        price = pricer.price(activity[3], TEMP, levels[3], 8)
        thermal = [LARGE] * NUM_CORES
        thermal[3] = price * 7 // 10
        result = run(cfg, activity, levels, inside, thermal=thermal,
                     policy=policy, bank=bank)
        check(f"band {name}: a thermal cut moves the core",
              not result["band"] and result["level"][3] < levels[3],
              f"(core 3 at level {result['level'][3]})")
        check(f"band {name}: the thermal cut's price fits",
              not fits(result, inside, [LARGE] * NUM_RAILS, thermal))


def test_band_rail_water():
    """Inside the band a core held above its rail's water level keeps its
    level: the rail share is the larger of the water level and the held
    share."""
    cfg = config()
    activity = [0x6000] * NUM_CORES
    levels = [12, 4, 5, 6, 7, 4, 5, 6] + [7] + [8] * 7
    bank = bank_for(cfg, activity, levels)
    floors = floor_sum(cfg, activity)
    inside = floors + bank["hold_total"] + bank["cheapest_raise"] - 1
    rail_floor = floors // NUM_RAILS
    rails = [rail_floor + bank["rail_hold"][0] + (1 << 10), LARGE]
    water = (rails[0] - rail_floor) // 8
    check("band rail water: core 0 is held above the water level",
          bank["hold"][0] > water,
          f"(held {bank['hold'][0]}, water {water} codes)")
    for policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT):
        name = "power" if policy == cm.POLICY_POWER else "gradient"
        result = run(cfg, activity, levels, inside, rail_budget=rails,
                     policy=policy, bank=bank)
        check(f"band rail water {name}: the band holds", result["band"])
        check(f"band rail water {name}: no core is cut",
              all(result["level"][c] >= levels[c] for c in range(NUM_CORES)),
              f"(levels {result['level'][:8]})")
        check(f"band rail water {name}: the price fits",
              not fits(result, inside, rails, [LARGE] * NUM_CORES))


def flat_price(core, level, rail_level):
    """A price of 10 per level and 1 per rail voltage step."""
    return 10 * level + rail_level


def fill_with(levels, rail_levels, grant, rail_budget, ceiling=None,
              thermal=None):
    """Fill round at rotation 0 on copies of the levels."""
    ceiling = ceiling or [15] * NUM_CORES
    thermal = thermal or [LARGE] * NUM_CORES
    return cm.fill_round(list(levels), list(rail_levels), ceiling, thermal,
                         grant, rail_budget, flat_price, 0)


def moves_by_policy(fill):
    """mu of the fill under every policy."""
    return [cm.moves_used(policy, fill) for policy in range(6)]


def scope_moves(fill, rails, cores, reason=None):
    """Whether mr and mt of the fill are the given lists under Power and
    Gradient and all 0 under every other policy, with every core bound by
    the package unless ``reason`` is given."""
    reason = reason or [cm.LIMIT_PACKAGE] * NUM_CORES
    for policy in range(6):
        moved = policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT)
        want_rails = list(rails) if moved else [False] * NUM_RAILS
        want_cores = list(cores) if moved else [False] * NUM_CORES
        if cm.rail_moves_used(policy, fill, reason) != want_rails:
            return False
        if cm.thermal_moves_used(policy, fill, reason) != want_cores:
            return False
    return True


def result_moves(result, policy, rails, cores):
    """Whether an allocation's mr and mt are the given lists, or all 0
    under a policy other than Power and Gradient."""
    if policy not in (cm.POLICY_POWER, cm.POLICY_GRADIENT):
        rails = [False] * NUM_RAILS
        cores = [False] * NUM_CORES
    return (result["rail_moves_used"] == list(rails)
            and result["thermal_moves_used"] == list(cores))


def saturation(result):
    """The saturated flags of one allocation."""
    return (result["pkg_saturated"], result["rail_saturated"],
            result["thermal_saturated"])


def test_moves_used():
    """mu on hand-built fill rounds, then the moves flag and the saturated
    flags, which mu leaves alone, in whole allocations."""
    only_moves = [False, False, True, True, False, False]
    every = [True] * NUM_CORES
    none = [False] * NUM_CORES

    # Raise cores at level 5 under rails at 8. Each costs 10 on a price of
    # 58 and lifts no rail.
    levels = [5] * NUM_CORES
    rails = [8, 8]
    held = 58 * NUM_CORES
    rail_held = 58 * 8
    fill = fill_with(levels, rails, held + 160, [LARGE, LARGE])
    check("fill: every raise costs 10",
          fill["charge"] == [10] * NUM_CORES and not any(fill["payer"]))
    check("fill: every raise taken",
          fill["rail_ok"] == every and fill["accepted"] == every)
    check("fill: mu only under Power and Gradient",
          moves_by_policy(fill) == only_moves)
    check("fill: mr and mt set only under Power and Gradient",
          scope_moves(fill, [True, True], every))
    bound = [cm.LIMIT_PACKAGE] * NUM_CORES
    bound[9] = cm.LIMIT_RAIL
    bound[2] = cm.LIMIT_THERMAL
    bound[4] = cm.LIMIT_NONE
    check("fill: a core bound by its rail clears mr, one bound by its "
          "thermal budget clears mt",
          scope_moves(fill, [True, False], [c != 2 for c in range(NUM_CORES)],
                      bound))

    # Leave the package one code short of the last raise
    fill = fill_with(levels, rails, held + 159, [LARGE, LARGE])
    check("fill: the package refuses the last raise",
          fill["rail_ok"] == every
          and fill["accepted"] == every[:15] + [False])
    check("fill: a package refusal clears mu",
          moves_by_policy(fill) == [False] * 6)
    check("fill: a package refusal keeps mr and mt",
          scope_moves(fill, [True, True], every))

    # Give rail 1 room for seven of its eight raises
    short_rail = [LARGE, rail_held + 79]
    fill = fill_with(levels, rails, held + 160, short_rail)
    check("fill: rail 1 refuses core 15",
          fill["rail_ok"] == every[:15] + [False]
          and fill["accepted"] == fill["rail_ok"])
    check("fill: a rail refusal keeps mu",
          moves_by_policy(fill) == only_moves)
    check("fill: the refusing rail clears its mr alone",
          scope_moves(fill, [True, False], every))
    fill = fill_with(levels, rails, held + 149, short_rail)
    check("fill: the package refuses core 14 past the rail's refusal",
          fill["accepted"] == every[:14] + [False, False])
    check("fill: a rail refusal does not hide a package refusal",
          moves_by_policy(fill) == [False] * 6)
    check("fill: mr of the refusing rail clear after a package refusal",
          scope_moves(fill, [True, False], every))

    # Hold every core at its ceiling
    fill = fill_with(levels, rails, held, [LARGE, LARGE], ceiling=levels)
    check("fill: no eligible core",
          not any(fill["eligible"]) and not any(fill["rail_ok"]))
    check("fill: mu holds without a raise",
          moves_by_policy(fill) == only_moves)
    check("fill: mr and mt hold at the ceilings",
          scope_moves(fill, [True, True], every))

    # Refuse core 3's raise by its thermal budget, one code below the
    # raised price of 68. Core 4's budget equals that price and core 5,
    # at its ceiling, has a budget below its present price.
    thermal = [LARGE] * NUM_CORES
    thermal[3] = 67
    thermal[4] = 68
    thermal[5] = 50
    ceiling = [15] * NUM_CORES
    ceiling[5] = 5
    fill = fill_with(levels, rails, 58 * NUM_CORES + 160, [LARGE, LARGE],
                     ceiling=ceiling, thermal=thermal)
    check("fill: core 3 refused by its thermal budget, core 4 raised",
          not fill["eligible"][3] and fill["accepted"][4]
          and not fill["eligible"][5])
    refused = every[:3] + [False] + every[4:]
    check("fill: mt clear for the core that its thermal budget refused",
          scope_moves(fill, [True, True], refused))
    check("fill: a thermal refusal keeps mu",
          moves_by_policy(fill) == only_moves)

    # Hold core 3 at the top level and the others one below, with every
    # thermal budget below the price at the top level
    top = [14] * NUM_CORES
    top[3] = 15
    fill = fill_with(top, [15, 15], 0, [LARGE, LARGE],
                     thermal=[160] * NUM_CORES)
    check("fill: mt set only for the core at the top level",
          not any(fill["eligible"])
          and scope_moves(fill, [True, True], [c == 3 for c in
                                               range(NUM_CORES)]))

    # Lift rail 0 from level 8. Its payer is charged 11 + 8 - 1 = 18 and
    # its other cores 99 - 89 = 10.
    lifted = [8] * 8 + [5] * 8
    held = 88 * 8 + 58 * 8
    fill = fill_with(lifted, rails, held + 168, [LARGE, LARGE])
    check("fill: the lift's charges",
          fill["charge"] == [18] + [10] * 15
          and fill["payer"] == [True] + [False] * 15)
    check("fill: the lift and every raise taken",
          fill["accepted"] == every and fill["lifted"] == [True, False]
          and moves_by_policy(fill) == only_moves)
    fill = fill_with(lifted, rails, held + 167, [LARGE, LARGE])
    check("fill: the package refuses core 15 after the lift",
          fill["accepted"] == every[:15] + [False]
          and moves_by_policy(fill) == [False] * 6)

    # Leave rail 0 one code short of its payer
    fill = fill_with(lifted, rails, held + 80, [88 * 8 + 17, LARGE])
    check("fill: rail 0 refuses its payer and its other cores",
          fill["rail_ok"] == none[:8] + every[8:]
          and fill["accepted"] == fill["rail_ok"]
          and fill["lifted"] == [False, False])
    check("fill: mu with a whole rail refused",
          moves_by_policy(fill) == only_moves)
    check("fill: mr clear for the rail that refused its payer",
          scope_moves(fill, [False, True], every))

    # Allocate on held levels 4 to 7 with rail 1 at its ceilings
    cfg = config()
    cfg.sw_ceiling = [15] * 8 + [4, 5, 6, 7] * 2
    activity = [0x6000] * NUM_CORES
    steps = [4, 5, 6, 7] * 4
    bank = bank_for(cfg, activity, steps)
    floors = floor_sum(cfg, activity)
    ample = floors + bank["hold_total"] + 400000
    for policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT):
        result = run(cfg, activity, steps, ample, policy=policy, count=2,
                     bank=bank)
        accepted = result["fill_accepted"]
        check(f"mu {policy}: the fill round took every raise",
              any(accepted) and accepted == result["fill_rail_ok"])
        check(f"mu {policy}: moves used, package not saturated below the ceilings",
              result["pkg_moves_used"] and not result["pkg_saturated"]
              and max(result["level"][:8]) < 15,
              f"(levels {result['level']})")
        check(f"mu {policy}: only the rail at its ceilings saturates",
              saturation(result)[1:] == ([False, True],
                                         none[:8] + every[8:]))
        check(f"mu {policy}: mr and mt set on every scope",
              result_moves(result, policy, [True, True], every))

    # Stop the fill round part way
    short = floors + bank["hold_total"] + 100000
    for policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT):
        result = run(cfg, activity, steps, short, policy=policy, count=2,
                     bank=bank)
        refused = [ok and not taken for ok, taken
                   in zip(result["fill_rail_ok"], result["fill_accepted"])]
        check(f"mu {policy}: the package refuses a raise", any(refused))
        check(f"mu {policy}: clear after a package refusal",
              not result["pkg_moves_used"] and not result["pkg_saturated"])
        check(f"mu {policy}: mr and mt kept after a package refusal",
              result_moves(result, policy, [True, True], every))

    # Cut rail 0 below its held sum on equal levels. The fill round then
    # takes every raise that the rails let through under every policy.
    cfg = config()
    flat = [6] * NUM_CORES
    bank = bank_for(cfg, activity, flat)
    floors = floor_sum(cfg, activity)
    pricer = cm.Pricer(cfg)
    floor_price = [pricer.price(a, TEMP, 0, 0) for a in activity]
    cut = [sum(floor_price[:8]) + bank["rail_hold"][0] - 8000, LARGE]
    grant = floors + bank["hold_total"] + 200000
    for policy in range(6):
        result = run(cfg, activity, flat, grant, rail_budget=cut,
                     policy=policy, count=2, bank=bank)
        eligible = result["fill_eligible"]
        rail_ok = result["fill_rail_ok"]
        check(f"rail cut {policy}: rail 0 refuses a raise",
              any(e and not ok for e, ok in zip(eligible, rail_ok)))
        check(f"rail cut {policy}: the package takes every other raise",
              result["fill_accepted"] == rail_ok)
        used = policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT)
        check(f"rail cut {policy}: mu {used}",
              result["pkg_moves_used"] == used
              and saturation(result) == (False, [False, False], none),
              f"(levels {result['level']})")
        check(f"rail cut {policy}: mr clear for rail 0 alone",
              result_moves(result, policy, [False, True], every),
              f"(mr {result['rail_moves_used']})")

    # Hold every thermal budget at the floor price, so no raise fits. mu
    # holds whatever the grant, and no scope saturates below the ceilings.
    cfg = config(0)
    bank = bank_for(cfg, activity, flat)
    for offset in (-1, 0):
        for policy in range(6):
            result = run(cfg, activity, flat, floors + offset,
                         thermal=floor_price, policy=policy, count=2,
                         bank=bank)
            used = policy in (cm.POLICY_POWER, cm.POLICY_GRADIENT)
            check(f"no raise {policy}, grant {offset:+d}: setting",
                  not any(result["fill_eligible"])
                  and result["pkg_floored"] == (offset < 0)
                  and max(result["level"]) == 0)
            check(f"no raise {policy}, grant {offset:+d}: flags",
                  result["pkg_moves_used"] == used
                  and saturation(result) == (False, [False, False], none))
            check(f"no raise {policy}, grant {offset:+d}: mt clear on "
                  f"every core, mr set on every rail",
                  result_moves(result, policy, [True, True], none))

    # Refuse the raises of rail 1's even cores by their thermal budgets,
    # one code below the raised price, on an ample grant
    cfg = config()
    bank = bank_for(cfg, activity, flat)
    ample = floors + bank["hold_total"] + 400000
    pricer = cm.Pricer(cfg)
    for policy in range(6):
        result = run(cfg, activity, flat, ample, policy=policy, count=2,
                     bank=bank)
        levels = result["searched"]
        rail_level = result["rail_voltage"]
        thermal = [LARGE] * NUM_CORES
        for c in range(8, NUM_CORES, 2):
            k = rail_level[c // 8]
            up = min(levels[c] + 1, 15)
            thermal[c] = pricer.price(activity[c], TEMP, up, max(up, k)) - 1
        result = run(cfg, activity, flat, ample, thermal=thermal,
                     policy=policy, count=2, bank=bank)
        hot = [c >= 8 and c % 2 == 0 for c in range(NUM_CORES)]
        check(f"thermal refusal {policy}: the same search, the even cores "
              f"of rail 1 not eligible",
              result["searched"] == levels
              and result["rail_voltage"] == rail_level
              and not any(result["fill_eligible"][c] for c in range(NUM_CORES)
                          if hot[c])
              and any(result["fill_accepted"]))
        check(f"thermal refusal {policy}: mt clear for the refused cores",
              result_moves(result, policy, [True, True],
                           [not h for h in hot]),
              f"(mt {result['thermal_moves_used']})")

    # Publish every flag as 0 on zero tables
    result = cm.allocate(cfg, activity, [TEMP] * NUM_CORES, no_caps(),
                         opstate(flat), ample, [LARGE] * NUM_RAILS,
                         [LARGE] * NUM_CORES, 0, bank=bank,
                         policy=cm.POLICY_POWER, committed=False)
    check("zero tables: mu, mr and mt clear",
          not result["pkg_moves_used"]
          and result["rail_moves_used"] == [False] * NUM_RAILS
          and result["thermal_moves_used"] == none)


def window_at(cfg, levels, activity):
    """Steady window of every core at its level, its rail at the table
    voltage of its fastest core, with A set so that act_unit equals the
    core's activity per clock."""
    freq = np.array(cfg.level_freq)
    counts = []
    for c, level in enumerate(levels):
        target = (activity[c] * int(freq[level])) >> 12
        counts.append([target // 255, target % 255])
    volts = [cfg.op_vmin[max(levels[r * 8:r * 8 + 8])] * cm.VRAIL_PER_VCODE
             for r in range(NUM_RAILS)]
    window = em.Window(counts=counts, powered=[256] * NUM_CORES,
                       vsum=[256 * v for v in volts],
                       v2sum=[256 * v * v for v in volts],
                       temp=[TEMP] * NUM_CORES,
                       fsum=[256 * int(freq[level]) for level in levels])
    bank = em.Bank(coef=[0xFF00, 0x0100], level_freq=cfg.level_freq,
                   leak_grid=cfg.leak_grid)
    return em.estimate_fixed(window, bank)


def test_price_against_estimate(rng):
    """The allocation's price is what the estimator measures at its levels.

    Each core's price floors its frequency scale ``fs`` to 2^-12, which
    loses up to ``a >> 12`` codes, so the bound per core is that plus the
    4 codes of the allocator chapter.
    """
    worst = 0
    worst_codes = 0
    worst_chapter = 0
    lifted = 0
    for policy in range(6):
        for _ in range(40):
            cfg = config()
            activity = [int(v) for v in rng.integers(0x800, 0xC000,
                                                     NUM_CORES)]
            levels = [int(v) for v in rng.integers(0, 16, NUM_CORES)]
            classes = [int(v) for v in rng.integers(0, 3, NUM_CORES)]
            floors = floor_sum(cfg, activity)
            grant = floors + int(rng.integers(0, 40 << 16))
            rails = [LARGE] * NUM_RAILS
            if rng.random() < 0.3:
                rails[0] = floors // 2 + int(rng.integers(0, 15 << 16))
            result = run(cfg, activity, levels, grant, rail_budget=rails,
                         policy=policy, classes=classes)
            if any(l < k for l, k in zip(
                    result["level"], [result["rail_voltage"][c // 8]
                                      for c in range(NUM_CORES)])):
                lifted += 1
            faults = fits(result, grant, rails, [LARGE] * NUM_CORES)
            if faults:
                check(f"policy {policy}: price fits", False,
                      f"({', '.join(faults)})")
            estimate = window_at(cfg, result["level"], activity)
            difference = abs(int(estimate["pkg_power"]) - result["pkg_priced"])
            bound = sum(4 + (a >> 12) for a in activity)
            worst = max(worst, difference / bound)
            codes = cm.price_bound(cfg, result["level"], 0)
            worst_codes = max(worst_codes, difference / codes)
            chapter = cm.price_bound(cfg, result["level"],
                                     result["pkg_priced"])
            worst_chapter = max(worst_chapter, difference / chapter)
    check("price against the estimate at the chosen levels", worst <= 1.0,
          f"(worst {worst:.2f} of the bound, {lifted} allocations with a "
          f"core below its rail's level)")
    print(f"test_control_model: the same differences reach "
          f"{worst_codes:.2f} of the chapter's per-core codes alone")
    check("price against the estimate within the allocator chapter's bound",
          worst_chapter <= 1.0, f"(worst {worst_chapter:.3f} of the bound)")


def test_predictor():
    """Held levels over a whole window give a delta of 0."""
    cfg = config()
    activity = [0x7000 + 0x100 * c for c in range(NUM_CORES)]
    levels = [c % 16 for c in range(NUM_CORES)]
    favg = [cfg.level_freq[level] for level in levels]
    pkg, rails = cm.predict(cfg, activity, [TEMP] * NUM_CORES, levels, favg,
                            levels, [1 << 20] * NUM_RAILS, NUM_RAILS)
    check("predictor: held levels give 0", pkg == 0 and rails == [0, 0])
    raised = [min(level + 1, 15) for level in levels]
    pkg, _ = cm.predict(cfg, activity, [TEMP] * NUM_CORES, levels, favg,
                        raised, [1 << 20] * NUM_RAILS, NUM_RAILS)
    check("predictor: raised levels give a positive delta", pkg > 0)

    # The window priced at its own scale and voltage: a steady window at
    # the table voltage gives 0, and a rail still slewing down from a higher
    # level gives the window's higher price, so the delta is negative
    pricer = cm.Pricer(cfg)
    tops = [max(levels[r * 8:r * 8 + 8]) for r in range(NUM_RAILS)]
    scale = [pricer.scale[k] for k in tops]
    vavg = [pricer.volts[k] for k in tops]
    pkg, rails = cm.predict(cfg, activity, [TEMP] * NUM_CORES, levels, favg,
                            levels, [1 << 20] * NUM_RAILS, NUM_RAILS,
                            window_scale=scale, window_vavg=vavg)
    check("predictor: steady window at its own voltage gives 0",
          pkg == 0 and rails == [0, 0])
    # Hold every level with the clock stopped for the second half of each
    # window: the bank's favg keeps the delta at 0, Favg would not
    level_cycles = np.tile(np.array(levels), (256, 1))
    clocked = np.zeros((256, NUM_CORES), dtype=np.int64)
    clocked[:128] = 1
    volts = np.tile(np.array(vavg)[np.arange(NUM_CORES) // 8], (256, 1))
    window = em.window_from_cycles(
        np.zeros((256, NUM_CORES, 2)), volts[:, ::8],
        np.ones((256, NUM_CORES)), [TEMP] * NUM_CORES,
        freq=em.frequency_in_force(level_cycles, cfg.level_freq),
        clocked=clocked)
    bank = em.Bank(coef=[0xFF00, 0x0100], level_freq=cfg.level_freq,
                   leak_grid=cfg.leak_grid)
    estimate = em.estimate_fixed(window, bank)
    gated_favg = [int(v) for v in estimate["favg"]]
    pkg, rails = cm.predict(cfg, activity, [TEMP] * NUM_CORES, levels,
                            gated_favg, levels, [1 << 20] * NUM_RAILS,
                            NUM_RAILS, window_scale=scale, window_vavg=vavg)
    check("predictor: half clock-gated window at favg gives 0",
          pkg == 0 and rails == [0, 0], f"({pkg} codes)")
    clocked_favg = [int(v) for v in estimate["fclocked"]]
    pkg, _ = cm.predict(cfg, activity, [TEMP] * NUM_CORES, levels,
                        clocked_favg, levels, [1 << 20] * NUM_RAILS,
                        NUM_RAILS, window_scale=scale, window_vavg=vavg)
    check("predictor: the same window at Favg keeps a standing delta",
          pkg > 0, f"({pkg} codes)")

    high = [pricer.volts[min(k + 1, 15)] for k in tops]
    slew = [(v + h) // 2 for v, h in zip(vavg, high)]
    slew_scale = [(v * v) >> 16 for v in slew]
    pkg, _ = cm.predict(cfg, activity, [TEMP] * NUM_CORES, levels, favg,
                        levels, [1 << 20] * NUM_RAILS, NUM_RAILS,
                        window_scale=slew_scale, window_vavg=slew)
    expected = sum(
        pricer.price(activity[c], TEMP, levels[c], tops[c // 8])
        - pricer.price_window(activity[c], TEMP, favg[c],
                              slew_scale[c // 8], slew[c // 8])
        for c in range(NUM_CORES))
    check("predictor: a window above the table voltage gives its excess",
          pkg == expected and pkg < 0, f"({pkg} codes)")


def test_signed_guard():
    """The hybrid guard is a signed rail code."""
    check("guard field 0xFE70 is -400", cm.signed_guard(0xFE70) == -400)
    check("guard field 0x0190 is 400", cm.signed_guard(0x0190) == 400)
    limit = 100 << 16
    check("negative guard, margin above it: no trim",
          cm.hybrid_trim(limit, 64, [-300, -350], -400) == 0)
    check("negative guard, margin below it: trim by the shortfall",
          cm.hybrid_trim(limit, 64, [-560, -100], -400) == (64 * 160) << 8)
    check("positive guard as before",
          cm.hybrid_trim(limit, 64, [240], 400) == min(limit,
                                                       (64 * 160) << 8))


def test_fault_trace():
    """Faults and ceilings of the sequencer from a device trace with stray
    acknowledges, one in the restart guard, a timeout and clears."""
    events = [
        (50, "cstray", 10, 0),
        (100, "creq", 3, 12), (110, "cack", 3, 0),
        (150, "creq", 5, 15), (160, "cack", 5, 0),
        (170, "vreq", 1, 200), (180, "vack", 1, 0),
        (185, "creq", 8, 15), (190, "cack", 8, 0),
        (200, "cstray", 5, 0), (220, "creq", 5, 6), (230, "cack", 5, 0),
        (250, "vstray", 1, 0), (260, "creq", 9, 4), (270, "cack", 9, 0),
        (400, "creq", 7, 10), (480, "cstray", 7, 0),
        (500, "cstray", 8, 0)]
    clears = [(300, "core", 5), (320, "rail", 1), (490, "core", 7),
              (500, "core", 8)]
    trace = cm.OpStateTrace(0, 1000, NUM_CORES, events, clears,
                            lambda cycle: 64, lambda cycle: 64)

    # Acknowledge in the restart guard, before the channel's first request
    check("acknowledge before the first request: no fault",
          not trace.fault("core", 10, 51) and not trace.fault("core", 10, 900))

    # Clean handshake narrows the ceiling
    check("clean handshake: ceiling at the acknowledged level",
          trace.ceiling(3, 110) == 15 and trace.ceiling(3, 111) == 12)

    # Stray acknowledge sets the fault from the next cycle until the clear
    check("stray clock acknowledge: fault from the next cycle",
          not trace.fault("core", 5, 200) and trace.fault("core", 5, 201))
    check("stray clock acknowledge: fault held until the clear",
          trace.fault("core", 5, 300) and not trace.fault("core", 5, 301))
    check("handshake during a stray fault: ceiling not narrowed",
          trace.ceiling(5, 240) == 15)
    check("stray regulator acknowledge: rail fault until the clear",
          not trace.fault("rail", 1, 250) and trace.fault("rail", 1, 251)
          and trace.fault("rail", 1, 320)
          and not trace.fault("rail", 1, 321))
    check("rail fault: core handshake still clean",
          trace.ceiling(9, 271) == 4)
    state = trace.at(280)
    check("opstate during a rail fault",
          state["rail_fault"] == [False, True]
          and state["core_fault"][5] and not state["core_fault"][9])

    # Timeout, a late acknowledge after it, and one clear for both
    check("timeout: fault from the cycle after the last timeout cycle",
          not trace.fault("core", 7, 463) and trace.fault("core", 7, 464))
    check("late acknowledge: fault held, cleared by one clear",
          trace.fault("core", 7, 481) and trace.fault("core", 7, 490)
          and not trace.fault("core", 7, 491))
    check("timeout: ceiling kept at the requested level",
          trace.ceiling(7, 600) == 15)

    # A set in the cycle of a clear wins
    check("stray acknowledge in the cycle of a clear: fault stays set",
          trace.fault("core", 8, 501) and trace.fault("core", 8, 900))


def pi_case(integrator, error, kp=0, ki=0, top=LARGE, saturated=False,
            floored=False, priced=None, kind=cm.SCOPE_PACKAGE, high=False,
            moves=False, setpoint=None):
    """One controller step from a given integrator; (integrator, output)."""
    scope = cm.PiScope(integrator=integrator, high=high)
    out = cm.pi_step(scope, error, kp, ki, top, kind, saturated, floored,
                     priced, moves, setpoint)
    return scope.integrator, out


def raises(**case):
    """True when a controller step refuses its arguments."""
    try:
        pi_case(0, 256, ki=0x40, **case)
    except ValueError:
        return True
    return False


def test_windup_rule():
    """Each branch of the integrator update of the capping chapter."""
    # No control at all: held at max, whatever the flags
    check("gains 0, saturated at a priced sum of 0: integrator at max",
          pi_case(0, 5000, saturated=True, priced=0) == (LARGE, LARGE))
    check("gains 0, floored, below max: integrator back at max",
          pi_case(3, -5000, floored=True, top=7000) == (7000, 7000))
    check("gains 0, rail below its priced sum: integrator at max",
          pi_case(3, 5000, top=7000, priced=0, kind=cm.SCOPE_RAIL)
          == (7000, 7000))

    # Proportional only: step 0, the usual rule
    watts = 1 << 16
    check("kp 0.125, ki 0, saturated at 12 W, error 88 W: priced plus p",
          pi_case(200 * watts, 88 * watts, kp=0x20, top=200 * watts,
                  saturated=True, priced=12 * watts)
          == (12 * watts, 23 * watts))
    check("kp only, saturated, negative error: the priced sum",
          pi_case(50000, -256, kp=0x40, saturated=True, priced=9000)
          == (9000, 9000 - 64))
    check("kp only, core scope, negative error: integrator kept",
          pi_case(100, -1, kp=0x01, kind=cm.SCOPE_CORE, top=0xFFFFFF,
                  priced=0) == (100, 100 - 64))
    check("kp only, free scope above a lowered max: clamped to max",
          pi_case(9000, 256, kp=0x40, top=7000) == (7000, 7000))

    # Saturated, step not negative: the priced sum, bounded by max
    check("saturated, positive error: up to the priced sum",
          pi_case(1000, 256, ki=0x40, saturated=True, priced=9000)[0]
          == 9000)
    check("saturated, positive error: down to the priced sum",
          pi_case(50000, 256, ki=0x40, saturated=True, priced=9000)[0]
          == 9000)
    check("saturated, error 0: the priced sum",
          pi_case(1000, 0, ki=0x40, saturated=True, priced=9000)[0] == 9000)
    check("saturated, priced sum above max: max",
          pi_case(10, 256, ki=0x40, top=7000, saturated=True,
                  priced=9000)[0] == 7000)
    check("saturated, step 0 from a small error: the priced sum",
          pi_case(10, 1, ki=1, saturated=True, priced=900)[0] == 900)
    check("saturated core scope, positive error: the priced sum",
          pi_case(0, 8, ki=0x80, kind=cm.SCOPE_CORE, top=0xFFFFFF,
                  saturated=True, priced=0x2000)[0] == 0x2000)
    check("saturated rail, positive error: the priced sum, not an eighth "
          "above it",
          pi_case(1000, 256, ki=0x40, kind=cm.SCOPE_RAIL, saturated=True,
                  priced=8000)[0] == 8000)

    # Saturated, downward step: integrates down, bounded by the priced sum
    check("saturated, negative error: integrates down from below the sum",
          pi_case(2000, -256, ki=0x40, saturated=True, priced=9000)[0]
          == 2000 - 64)
    check("saturated, negative error: clamped to the priced sum",
          pi_case(50000, -256, ki=0x40, saturated=True, priced=9000)[0]
          == 9000)
    check("saturated and floored, negative error: step dropped",
          pi_case(2000, -256, ki=0x40, saturated=True, floored=True,
                  priced=9000)[0] == 2000)
    check("saturated, negative error: never below 0",
          pi_case(10, -256, ki=0x40, saturated=True, priced=9000)[0] == 0)

    # Not saturated: the step of PI arithmetic, with its blocking flags
    check("free package, positive error: integrates up by ki * e",
          pi_case(2000, 256, ki=0x40, priced=100)[0] == 2064)
    check("free package after a high output: upward step dropped",
          pi_case(2000, 256, ki=0x40, high=True)[0] == 2000)
    check("free package, negative error: integrates down",
          pi_case(2000, -256, ki=0x40)[0] == 1936)
    check("free package near max: clamped to max",
          pi_case(6990, 2560, ki=0x40, top=7000)[0] == 7000)

    # Missing inputs are refused
    check("rail with kp without its priced sum: refused",
          raises(kp=0x10, kind=cm.SCOPE_RAIL))
    check("moved core without its priced sum: refused",
          raises(kind=cm.SCOPE_CORE, moves=True))
    check("rail and core with kp 0 and no flag need no priced sum",
          not raises(kind=cm.SCOPE_RAIL)
          and not raises(kp=0x10, kind=cm.SCOPE_CORE))
    check("saturated package without its priced sum: refused",
          raises(saturated=True))
    check("moved package without its set point: refused",
          raises(moves=True, priced=0))
    check("scope kind given as a flag: refused", raises(kind=True))


def test_eighth_rule():
    """The bound of a rail with a nonzero kp whose moves flag is clear."""
    rail = dict(kp=0x10, ki=0x40, kind=cm.SCOPE_RAIL)
    check("rail below an eighth over its priced sum: ordinary step",
          pi_case(2000, 256, priced=2000, **rail)[0] == 2064)
    check("rail stepping past an eighth over its priced sum: stops there",
          pi_case(2200, 256, priced=2000, **rail)[0] == 2250)
    check("rail at an eighth over its priced sum: held, output p above",
          pi_case(2250, 256, priced=2000, **rail) == (2250, 2266))
    check("rail above an eighth over its priced sum: held",
          pi_case(5000, 256, priced=2000, **rail) == (5000, 5016))
    check("rail above an eighth over its priced sum: falls on a negative "
          "error",
          pi_case(5000, -256, priced=2000, **rail)[0] == 4936)
    check("rail just above the bound: falls past it",
          pi_case(2260, -256, priced=2000, **rail)[0] == 2196)
    check("rail above the bound, floored: held on a negative error",
          pi_case(5000, -256, floored=True, priced=2000, **rail)[0] == 5000)
    check("rail bound rounds the eighth down",
          pi_case(0, 2560, priced=15, **rail)[0] == 16
          and pi_case(0, 2560, priced=7, **rail)[0] == 7)
    check("rail with a priced sum of 0: never rises",
          pi_case(100, 256, priced=0, **rail)[0] == 100
          and pi_case(0, 256, priced=0, **rail)[0] == 0)
    check("rail bound above max: max",
          pi_case(6990, 2560, top=7000, priced=9000, **rail)[0] == 7000)
    check("rail above a lowered max: back at max",
          pi_case(9000, 256, top=7000, priced=100, **rail)[0] == 7000
          and pi_case(9000, -256, top=7000, priced=100, **rail)[0] == 7000)
    check("rail, kp only, above the bound: integrator kept",
          pi_case(5000, 256, kp=0x40, kind=cm.SCOPE_RAIL, priced=2000)
          == (5000, 5064))
    check("rail with a large error: no set-point branch",
          pi_case(2000, 80000, priced=3000, setpoint=1000, **rail)[0]
          == 3375)

    # Scopes left out of the bound
    check("rail with kp 0 without the flag: rises past the bound",
          pi_case(2200, 256, ki=0x40, kind=cm.SCOPE_RAIL, priced=2000)[0]
          == 2264
          and pi_case(5000, 256, ki=0x40, kind=cm.SCOPE_RAIL,
                      priced=0)[0] == 5064)
    core = dict(kp=0x01, ki=0x01, kind=cm.SCOPE_CORE, top=0xFFFFFF)
    check("core with kp without the flag: rises past an eighth over its "
          "priced sum",
          pi_case(0x1000, 16, priced=0x1000, **core)[0] == 0x1400)
    check("core with kp above its priced sum without the flag: rises",
          pi_case(0x3000, 8, priced=0x2000, **core)[0] == 0x3200)
    check("package without moves above its priced sum: ordinary step",
          pi_case(5000, 256, kp=0x10, ki=0x40, priced=2000,
                  setpoint=80000)[0] == 5064)


def test_moves_rule():
    """The integrator bound of a scope whose moves are used up."""
    # Rail with its moves used: up to the priced sum, never pulled down
    rail = dict(ki=0x40, moves=True, kind=cm.SCOPE_RAIL)
    check("moved rail below its priced sum, positive step: integrates up",
          pi_case(2000, 256, priced=9000, **rail)[0] == 2064)
    check("moved rail below its priced sum, positive step: stops at the sum",
          pi_case(2000, 256, priced=2030, **rail)[0] == 2030)
    check("moved rail below its priced sum, negative step: integrates down",
          pi_case(2000, -256, priced=9000, **rail)[0] == 1936)
    check("moved rail above its priced sum, positive step: held",
          pi_case(5000, 256, priced=2000, **rail) == (5000, 5000))
    check("moved rail above its priced sum, negative step: integrates down",
          pi_case(5000, -256, priced=2000, **rail)[0] == 4936)
    check("moved rail above its priced sum by less than the step: held",
          pi_case(5000, -256, priced=4990, **rail)[0] == 4936
          and pi_case(4990, 256, priced=4980, **rail)[0] == 4990)
    check("moved rail, priced sum above max: bounded by max",
          pi_case(6990, 2560, top=7000, priced=9000, **rail)[0] == 7000)
    check("moved rail above a lowered max: back at max",
          pi_case(9000, -256, top=7000, priced=100, **rail)[0] == 7000
          and pi_case(9000, 256, top=7000, priced=100, **rail)[0] == 7000)
    check("moved rail with a large error: no set-point branch",
          pi_case(2000, 80000, priced=3000, **rail)[0] == 3000)
    check("moved rail, floored, negative step: step dropped",
          pi_case(5000, -256, floored=True, priced=2000, **rail)[0] == 5000)
    check("moved and saturated rail: the priced sum",
          pi_case(5000, 256, saturated=True, priced=2000, **rail)[0] == 2000)
    check("moved rail with both gains 0: max",
          pi_case(5000, 256, priced=2000, moves=True, kind=cm.SCOPE_RAIL)
          == (LARGE, LARGE))
    check("moved rail stops at its priced sum, a clear one with kp an "
          "eighth above",
          pi_case(2000, 2560, priced=2000, **rail)[0] == 2000
          and pi_case(2000, 2560, kp=0x10, ki=0x40, kind=cm.SCOPE_RAIL,
                      priced=2000)[0] == 2250)

    # Core with its moves used, thermal scaling: ki * e << 6
    core = dict(ki=0x01, moves=True, kind=cm.SCOPE_CORE, top=0xFFFFFF)
    check("moved core below its priced sum: integrates up",
          pi_case(0x1000, 4, priced=0x2000, **core)[0] == 0x1100)
    check("moved core below its priced sum: stops at the sum",
          pi_case(0x1000, 8, priced=0x1080, **core)[0] == 0x1080)
    check("moved core above its priced sum, positive step: held",
          pi_case(0x3000, 8, priced=0x2000, **core)[0] == 0x3000)
    check("moved core above its priced sum, negative step: integrates down",
          pi_case(0x3000, -8, priced=0x2000, **core)[0] == 0x2E00)

    # Package within an eighth of its set point: the ordinary rule
    setpoint = 80000
    pkg = dict(ki=0x40, moves=True, setpoint=setpoint)
    check("package within an eighth, below its priced sum: ordinary step",
          pi_case(2000, setpoint >> 3, priced=3000, **pkg)[0] == 4500)
    check("package within an eighth, below its priced sum: integrates up",
          pi_case(2000, setpoint >> 3, priced=9000, **pkg)[0] == 4500)
    check("package within an eighth, above its priced sum: ordinary step",
          pi_case(50000, setpoint >> 3, priced=3000, **pkg)[0] == 52500)
    check("package within an eighth, negative step: integrates down",
          pi_case(50000, -2560, priced=3000, **pkg)[0] == 49360)

    # Package above an eighth, kp 0: the set point, never pulled down to it
    above = (setpoint >> 3) + 1
    check("package above an eighth: rises past its priced sum",
          pi_case(2000, above, priced=3000, **pkg)[0] == 4500)
    check("package above an eighth: stops at the set point",
          pi_case(79000, above, priced=3000, **pkg)[0] == setpoint)
    check("package above an eighth, above its set point: held",
          pi_case(90000, above, priced=3000, **pkg)[0] == 90000)
    check("package above an eighth, set point at max: ordinary step",
          pi_case(2000, above, priced=3000, top=setpoint, **pkg)[0] == 4500)
    check("package above an eighth, integrator at max: max",
          pi_case(200000, above, priced=3000, top=200000, **pkg)[0]
          == 200000)
    check("package above an eighth, saturated: the priced sum",
          pi_case(2000, above, saturated=True, priced=3000, **pkg)[0]
          == 3000)
    check("package without moves above an eighth: ordinary step",
          pi_case(79000, above, ki=0x40, priced=3000,
                  setpoint=setpoint)[0] == 81500)

    # Package above an eighth, kp 0.125: the integrator at the set point
    pkg["kp"] = 0x20
    proportional = (0x20 * above) >> 8
    check("package climb with kp: the integrator stops at the set point, "
          "the grant p above it",
          pi_case(79000, above, priced=3000, **pkg)
          == (setpoint, setpoint + proportional))
    check("package climb with kp: below the set point, ordinary step",
          pi_case(70000, above, priced=3000, **pkg)[0] == 72500)
    check("package climb with kp, above the set point: held",
          pi_case(90000, above, priced=3000, **pkg)
          == (90000, 90000 + proportional))
    check("package climb with p above the set point: integrator at the "
          "set point",
          pi_case(300, 50000, kp=0x100, ki=0x40, moves=True, priced=0,
                  setpoint=800) == (800, 50800))


def test_moves_loop():
    """Each scope of the loop model takes its own moves flag."""
    watts = 1 << 16
    cfg = cm.CappingConfig(pkg_limit=40 * watts,
                           rail_limit=[20 * watts] * NUM_RAILS,
                           therm_limit=0x300, kp_pkg=0, ki_pkg=0x40,
                           kp_rail=0, ki_rail=0x40, kp_therm=0, ki_therm=0x01,
                           pkg_max=60 * watts, rail_max=30 * watts,
                           core_max=0x80000)
    loop = cm.CappingLoop(NUM_CORES, NUM_RAILS)
    temps = [0x200] * NUM_CORES
    flags = cm.empty_flags(NUM_CORES, NUM_RAILS)
    loop.period(cfg, 0, [0] * NUM_RAILS, temps, flags)
    loop.package = cm.PiScope(integrator=10 * watts)
    loop.rails = [cm.PiScope(integrator=10 * watts)
                  for _ in range(NUM_RAILS)]
    loop.cores = [cm.PiScope(integrator=0x10000) for _ in range(NUM_CORES)]
    flags["pkg_moves_used"] = True
    flags["rail_moves_used"] = [True, False]
    flags["thermal_moves_used"] = [c % 2 == 0 for c in range(NUM_CORES)]
    flags["pkg_priced"] = 12 * watts
    flags["rail_priced"] = [10 * watts + 100] * NUM_RAILS
    flags["thermal_priced"] = [0x10000 + 0x100] * NUM_CORES
    loop.period(cfg, 36 * watts, [19 * watts] * NUM_RAILS, temps, flags)
    rail_step = (0x40 * watts) >> 8
    core_step = (0x01 * 0x100) << 6
    check("loop: the package within an eighth takes the ordinary step",
          loop.package.integrator == 11 * watts)
    check("loop: the moved rail stops at its priced sum, the other rises",
          [scope.integrator for scope in loop.rails]
          == [10 * watts + 100, 10 * watts + rail_step])
    check("loop: the moved cores stop at their priced sums, the others rise",
          [scope.integrator for scope in loop.cores]
          == [0x10100 if c % 2 == 0 else 0x10000 + core_step
              for c in range(NUM_CORES)])

    # Rails with kp 0.0625 and their flags clear
    cfg.kp_rail = 0x10
    loop.rails = [cm.PiScope(integrator=10 * watts)
                  for _ in range(NUM_RAILS)]
    flags["rail_moves_used"] = [False, False]
    flags["rail_priced"] = [10 * watts, 9 * watts]
    loop.period(cfg, 36 * watts, [19 * watts] * NUM_RAILS, temps, flags)
    check("loop: a rail with kp rises below an eighth over its priced sum "
          "and stops there above it",
          [scope.integrator for scope in loop.rails]
          == [10 * watts + rail_step, 9 * watts + (9 * watts >> 3)])

    # Package more than an eighth below its hybrid set point, kp 0.125
    cfg.kp_pkg = 0x20
    cfg.hybrid_gain = 64
    loop.package = cm.PiScope(integrator=36 * watts)
    trim = cm.hybrid_trim(cfg.pkg_limit, cfg.hybrid_gain, [-2, 0], 0)
    setpoint = cfg.pkg_limit - trim
    error = setpoint - 20 * watts
    grant, _, _ = loop.period(cfg, 20 * watts, [19 * watts] * NUM_RAILS,
                              temps, flags, policy=cm.POLICY_HYBRID,
                              margins=[-2, 0])
    check("loop: the climbing package stops at its trimmed set point",
          trim == 2 * 64 << 8 and loop.package.integrator == setpoint
          and grant == setpoint + ((0x20 * error) >> 8),
          f"grant {grant}, set point {setpoint}")


def windup_flags(pkg, rails, cores, priced_pkg, priced_rail, priced_core):
    """Allocator flags with the saturated scopes and priced sums given."""
    flags = cm.empty_flags(NUM_CORES, NUM_RAILS)
    flags["pkg_saturated"] = pkg
    flags["rail_saturated"] = [rails] * NUM_RAILS
    flags["thermal_saturated"] = list(cores)
    flags["pkg_priced"] = priced_pkg
    flags["rail_priced"] = [priced_rail] * NUM_RAILS
    flags["thermal_priced"] = list(priced_core)
    return flags


def test_windup_loop():
    """The three top-level windup cases on the loop model."""
    full = 0x3FFFFFFF
    watts = 1 << 16
    temps = [TEMP] * NUM_CORES

    # Reset gains but the package's: every rail and thermal budget at max
    cfg = cm.CappingConfig(pkg_limit=full, rail_limit=[0x7FFFFFF] * NUM_RAILS,
                           therm_limit=0x3FF, kp_pkg=0x20, ki_pkg=0x40)
    loop = cm.CappingLoop(NUM_CORES, NUM_RAILS)
    at_max = True
    grants = []
    for period in range(12):
        priced = 0 if period < 4 else 2 * watts
        flags = windup_flags(period > 0, period > 0, [period > 0] * NUM_CORES,
                             NUM_CORES * priced, 8 * priced,
                             [priced] * NUM_CORES)
        power = 0 if period < 5 else NUM_CORES * priced
        grant, rails, cores = loop.period(cfg, power, [0] * NUM_RAILS, temps,
                                          flags)
        at_max &= rails == [cfg.rail_max] * NUM_RAILS
        at_max &= cores == [cfg.core_max] * NUM_CORES
        grants.append(grant)
    check("reset gains: every rail and thermal budget at max in every "
          "period", at_max)
    expected = (0x20 * (full - NUM_CORES * 2 * watts) >> 8) \
        + NUM_CORES * 2 * watts
    check("reset gains: saturated package follows its priced sum",
          grants[-1] == min(expected, full), f"grant {grants[-1]}")

    # Thermal gains 0: a core at a ceiling of 2, then raised
    cfg = cm.CappingConfig(pkg_limit=full, rail_limit=[0x7FFFFFF] * NUM_RAILS,
                           therm_limit=0x3FF, kp_pkg=0x20, ki_pkg=0x40,
                           pkg_max=40 * watts)
    loop = cm.CappingLoop(NUM_CORES, NUM_RAILS)
    budgets = []
    for period in range(16):
        raised = period >= 6
        core_price = [2 * watts] * NUM_CORES
        core_price[5] = 2 * watts if raised else watts // 2
        flags = windup_flags(True, True, [True] * NUM_CORES, sum(core_price),
                             8 * 2 * watts, core_price)
        flags["thermal_saturated"][5] = period != 6
        _, _, cores = loop.period(cfg, sum(core_price), [0] * NUM_RAILS,
                                  temps, flags)
        budgets.append(cores[5])
    check("thermal gains 0: the raised core's thermal budget stays at max",
          budgets == [cfg.core_max] * 16)

    # Cap at 75 % of the uncapped power after the swap, delay 2 periods
    uncapped = 30 * watts
    cfg = cm.CappingConfig(pkg_limit=full, rail_limit=[0x7FFFFFF] * NUM_RAILS,
                           therm_limit=0x3FF, kp_pkg=0x20, ki_pkg=0x40,
                           pkg_max=40 * watts)
    loop = cm.CappingLoop(NUM_CORES, NUM_RAILS)
    for period in range(6):
        priced = 0 if period < 3 else uncapped
        flags = windup_flags(period > 0, False, [False] * NUM_CORES, priced,
                             0, [0] * NUM_CORES)
        loop.period(cfg, priced, [0] * NUM_RAILS, temps, flags)
    check("uncapped and saturated: package integrator at the priced sum",
          loop.package.integrator == uncapped)
    cfg.pkg_limit = uncapped * 3 // 4
    measured = [uncapped, uncapped]
    first = None
    for period in range(40):
        flags = windup_flags(False, False, [False] * NUM_CORES, 0, 0,
                             [0] * NUM_CORES)
        grant, _, _ = loop.period(cfg, measured[-2], [0] * NUM_RAILS, temps,
                                  flags)
        if first is None:
            first = grant
        measured.append(min(grant, uncapped))
    error = uncapped // 4
    step = (0x40 * -error) >> 8
    check("cap after the swap: first grant from the priced sum",
          first == uncapped + step + ((0x20 * -error) >> 8),
          f"grant {first / watts:.2f} W")
    low = min(measured)
    check("cap after the swap: power stays above 98 % of the cap",
          low >= cfg.pkg_limit * 98 // 100, f"lowest {low / watts:.2f} W")
    check("cap after the swap: power within 1 % of the cap after 40 periods",
          abs(measured[-1] - cfg.pkg_limit) <= cfg.pkg_limit // 100)


def main():
    """Run every check."""
    rng = np.random.default_rng(11)
    test_priority_lift()
    test_unspent_lift()
    test_hot_core()
    test_band()
    test_band_rail_water()
    test_moves_used()
    test_price_against_estimate(rng)
    test_predictor()
    test_signed_guard()
    test_fault_trace()
    test_windup_rule()
    test_eighth_rule()
    test_moves_rule()
    test_moves_loop()
    test_windup_loop()
    if failures:
        print(f"test_control_model: {len(failures)} checks FAILED")
        return 1
    print("test_control_model: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
