"""Control-path reference model."""

from dataclasses import dataclass, field

import numpy as np

CORES_PER_RAIL = 8
NUM_LEVELS = 16
TOP_LEVEL = NUM_LEVELS - 1
POWER_W = 24
LEAK_POINTS = 9
VRAIL_PER_VCODE = 200
SLEW_UNIT = VRAIL_PER_VCODE * 256

LIMIT_NONE = 0
LIMIT_PACKAGE = 1
LIMIT_RAIL = 2
LIMIT_THERMAL = 3
LIMIT_FLOOR = 4
KEY_W = 30

POLICY_EQUAL = 0
POLICY_PRIORITY = 1
POLICY_POWER = 2
POLICY_GRADIENT = 3
POLICY_DEMAND = 4
POLICY_HYBRID = 5


def sat(value, width=POWER_W):
    """Return ``min(value, 2**width - 1)`` for non-negative input."""
    return min(int(value), (1 << width) - 1)


# Capping loop


def hybrid_trim(pkg_limit, gain, margins, guard=0):
    """Return the hybrid policy's package set-point trim in 2^-16 W.

    ``gain`` is POL_HYBRID.GAIN (UQ8.8, W per rail code), ``guard`` is
    POL_HYBRID.GUARD as a signed rail code (see ``signed_guard``) and
    ``margins`` holds the signed rail margins seen over the period that
    ends, of every rail.
    """
    shortfall = max(guard - min(margins), 0)
    return min(pkg_limit, (gain * shortfall) << 8)


def signed_guard(field):
    """POL_HYBRID.GUARD, 16 bits two's complement, as a signed rail code."""
    field &= 0xFFFF
    return field - (1 << 16) if field >> 15 else field


@dataclass
class PiScope:
    """Integrator and saturation flags of one controller."""

    integrator: int = 0
    high: bool = False
    low: bool = False


SCOPE_PACKAGE = "package"
SCOPE_RAIL = "rail"
SCOPE_CORE = "core"


def pi_step(scope, error, kp, ki, top, kind, saturated=False, floored=False,
            priced=None, moves=False, setpoint=None):
    """Run one period of one controller and return its output.

    ``scope`` is updated in place. ``kind`` is SCOPE_PACKAGE, SCOPE_RAIL or
    SCOPE_CORE, and the last takes the thermal scaling. ``priced`` is the
    allocator's priced sum for the scope, which a saturated scope, a rail
    or core with its moves used and a rail with a nonzero kp need.
    ``setpoint`` is the package set point, which the package needs while
    its moves are used.
    """
    if kind not in (SCOPE_PACKAGE, SCOPE_RAIL, SCOPE_CORE):
        raise ValueError(f"unknown scope kind {kind!r}")
    if kind == SCOPE_CORE:
        proportional = (kp * error) << 6
        step = (ki * error) << 6
    else:
        proportional = (kp * error) >> 8
        step = (ki * error) >> 8

    # Drop a step only when it pushes further into saturation
    block_up = saturated or scope.high
    block_down = floored or scope.low
    held = step
    if (step > 0 and block_up) or (step < 0 and block_down):
        held = 0

    # Bound the integrator
    integrator = scope.integrator
    no_control = kp == 0 and ki == 0
    lead = kind == SCOPE_RAIL and kp != 0
    if not no_control and priced is None and (
            saturated or lead or (moves and kind != SCOPE_PACKAGE)):
        raise ValueError(f"a {kind} scope needs its priced sum")
    if no_control:
        ceiling = top
    elif saturated:
        ceiling = min(priced, top)
    elif kind == SCOPE_PACKAGE:
        if moves and setpoint is None:
            raise ValueError("a package with its moves used needs its set point")
        climb = (moves and integrator < top and setpoint < top
                 and error > setpoint >> 3)
        ceiling = max(integrator, setpoint) if climb else top
    elif moves:
        ceiling = min(max(integrator, priced), top)
    elif lead:
        ceiling = min(max(integrator, priced + (priced >> 3)), top)
    else:
        ceiling = top

    # Update the integrator
    if no_control:
        scope.integrator = top
    elif saturated and step >= 0:
        scope.integrator = ceiling
    else:
        scope.integrator = min(max(integrator + held, 0), ceiling)
    total = proportional + scope.integrator
    scope.high = total >= top
    scope.low = total <= 0
    return min(max(total, 0), top)


@dataclass
class CappingConfig:
    """Configuration fields read by the capping loop."""

    pkg_limit: int
    rail_limit: list
    therm_limit: int
    kp_pkg: int = 0
    ki_pkg: int = 0
    kp_rail: int = 0
    ki_rail: int = 0
    kp_therm: int = 0
    ki_therm: int = 0
    pkg_max: int = (1 << 30) - 1
    rail_max: int = (1 << 30) - 1
    core_max: int = (1 << 24) - 1
    hybrid_gain: int = 0
    hybrid_guard: int = 0


@dataclass
class CappingLoop:
    """Every controller of the loop, from the first period after enable."""

    num_cores: int
    num_rails: int
    started: bool = False
    package: PiScope = field(default_factory=PiScope)
    rails: list = field(default_factory=list)
    cores: list = field(default_factory=list)
    trim: int = 0

    def period(self, cfg, pkg_power, rail_current, temp, flags=None,
               pkg_delta=0, rail_delta=None, policy=POLICY_EQUAL,
               margins=None):
        """Run one period and return (grant, rail budgets, thermal budgets).

        ``flags`` holds the allocator's floored and saturated flags latched
        at the start (keys as in ``allocate``'s result); None means all 0.
        ``policy`` is the value latched at the start and ``margins`` the
        signed rail margins of every rail over the period that ends. The
        trim in force is left in ``trim``.
        """
        if rail_delta is None:
            rail_delta = [0] * self.num_rails
        if flags is None:
            flags = empty_flags(self.num_cores, self.num_rails)

        # Lower the package set point under the hybrid policy, from the
        # second period after enable
        self.trim = 0
        if policy == POLICY_HYBRID and self.started:
            if not margins:
                raise ValueError("the hybrid policy needs the rail margins")
            self.trim = hybrid_trim(cfg.pkg_limit, cfg.hybrid_gain, margins,
                                    cfg.hybrid_guard)

        # Start every integrator at its max in the first period
        if not self.started:
            self.package = PiScope(integrator=cfg.pkg_max)
            self.rails = [PiScope(integrator=cfg.rail_max)
                          for _ in range(self.num_rails)]
            self.cores = [PiScope(integrator=cfg.core_max)
                          for _ in range(self.num_cores)]
            self.started = True

        error = (cfg.pkg_limit - self.trim) - (pkg_power + pkg_delta)
        grant = pi_step(self.package, error, cfg.kp_pkg, cfg.ki_pkg,
                        cfg.pkg_max, SCOPE_PACKAGE, flags["pkg_saturated"],
                        flags["pkg_floored"], flags["pkg_priced"],
                        flags["pkg_moves_used"], cfg.pkg_limit - self.trim)
        rails = []
        for rail in range(self.num_rails):
            error = cfg.rail_limit[rail] - (rail_current[rail]
                                            + rail_delta[rail])
            rails.append(pi_step(self.rails[rail], error, cfg.kp_rail,
                                 cfg.ki_rail, cfg.rail_max, SCOPE_RAIL,
                                 flags["rail_saturated"][rail],
                                 flags["rail_floored"][rail],
                                 flags["rail_priced"][rail],
                                 flags["rail_moves_used"][rail]))
        cores = []
        for core in range(self.num_cores):
            error = cfg.therm_limit - temp[core]
            cores.append(pi_step(self.cores[core], error, cfg.kp_therm,
                                 cfg.ki_therm, cfg.core_max, SCOPE_CORE,
                                 flags["thermal_saturated"][core],
                                 flags["thermal_floored"][core],
                                 flags["thermal_priced"][core],
                                 flags["thermal_moves_used"][core]))
        return grant, rails, cores


def empty_flags(num_cores, num_rails):
    """Allocator flags all clear."""
    return {
        "pkg_floored": False,
        "rail_floored": [False] * num_rails,
        "thermal_floored": [False] * num_cores,
        "pkg_saturated": False,
        "rail_saturated": [False] * num_rails,
        "thermal_saturated": [False] * num_cores,
        "pkg_moves_used": False,
        "rail_moves_used": [False] * num_rails,
        "thermal_moves_used": [False] * num_cores,
        "pkg_priced": 0,
        "rail_priced": [0] * num_rails,
        "thermal_priced": [0] * num_cores,
    }


# Allocator


@dataclass
class AllocConfig:
    """Configuration fields read by the allocator."""

    level_freq: list
    leak_grid: list
    op_vmin: list
    wake_activity: int
    min_activity: int
    sw_floor: list
    sw_ceiling: list


class Pricer:
    """Price of a core at a level on a rail at another level's voltage."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.volts = [v * VRAIL_PER_VCODE for v in cfg.op_vmin]
        self.scale = [(v * v) >> 16 for v in self.volts]
        clipped = [min(max(v, 0x4000), 0xBFFF) - 0x4000 for v in self.volts]
        self.vi = [(v >> 12) & 0x7 for v in clipped]
        self.vf = [v & 0xFFF for v in clipped]

    def price(self, activity, temp, level, rail_level, freq=None):
        """P(c, l, k) in 2^-16 W. ``freq`` replaces the level's frequency
        in the dynamic term where it is given."""
        if freq is None:
            freq = self.cfg.level_freq[level]
        return self.price_at(activity, temp, freq, self.scale[rail_level],
                             self.vi[rail_level], self.vf[rail_level])

    def price_window(self, activity, temp, freq, scale, vavg):
        """Price at a window's own frequency, rail scale (UQ2.14) and
        average voltage (rail codes), as the predictor takes a window."""
        clipped = min(max(vavg, 0x4000), 0xBFFF) - 0x4000
        return self.price_at(activity, temp, freq, scale,
                             (clipped >> 12) & 0x7, clipped & 0xFFF)

    def price_at(self, activity, temp, freq, scale, vi, vf):
        """Price from a frequency, a scale and a leakage voltage cell."""
        fs = (freq * scale) >> 14
        dynamic = (activity * fs) >> 12
        ti = (temp >> 7) & 0x7
        tf = temp & 0x7F
        grid = self.cfg.leak_grid
        l00 = grid[vi * LEAK_POINTS + ti]
        l01 = grid[vi * LEAK_POINTS + ti + 1]
        l10 = grid[(vi + 1) * LEAK_POINTS + ti]
        l11 = grid[(vi + 1) * LEAK_POINTS + ti + 1]
        low = l00 + (((l10 - l00) * vf) >> 12)
        high = l01 + (((l11 - l01) * vf) >> 12)
        leak = low + (((high - low) * tf) >> 7)
        return sat(dynamic + (leak << 4))


def commit_terms(cfg, activity, act_unit, gated):
    """a[c] and wk[c] of the commit work.

    act_unit is the estimator's activity per clock, the window's activity
    term over the core's average frequency in the window.
    """
    terms = []
    wake = []
    for value, unit, off in zip(activity, act_unit, gated):
        idle = bool(off) or value < cfg.min_activity
        wake.append(idle)
        terms.append(cfg.wake_activity if idle else int(unit))
    return terms, wake


def activity_per_clock(cfg, activity, act_unit, gated):
    """a[c] of the grant-independent work."""
    return commit_terms(cfg, activity, act_unit, gated)[0]


def rail_members(num_cores):
    """Cores of every rail, in index order."""
    num_rails = (num_cores + CORES_PER_RAIL - 1) // CORES_PER_RAIL
    return [list(range(r * CORES_PER_RAIL,
                       min((r + 1) * CORES_PER_RAIL, num_cores)))
            for r in range(num_rails)]


@dataclass
class CoreLimits:
    """Limits latched at budget.valid: ce, fl, kf and act."""

    ceiling: list
    floor: list
    rail_floor: list
    active: list


def core_limits(cfg, caps, opstate, num_cores):
    """Ceilings, floors and rail floors, with faulted cores pinned."""
    members = rail_members(num_cores)
    ceiling = []
    floor = []
    for c in range(num_cores):
        pinned = (opstate["core_fault"][c]
                  or opstate["rail_fault"][c // CORES_PER_RAIL])
        if pinned:
            ceiling.append(opstate["ceiling"][c])
            floor.append(opstate["ceiling"][c])
        else:
            top = min(cfg.sw_ceiling[c], caps[0][c], caps[1][c], caps[2][c])
            bottom = min(cfg.sw_floor[c], top)
            ceiling.append(top)
            floor.append(bottom)
    rail_floor = [max(floor[c] for c in cores) for cores in members]
    active = [ceiling[c] > floor[c] for c in range(num_cores)]
    return CoreLimits(ceiling, floor, rail_floor, active)


def zero_limits(num_cores):
    """Limits before the first capping result."""
    num_rails = len(rail_members(num_cores))
    return CoreLimits([0] * num_cores, [0] * num_cores, [0] * num_rails,
                      [False] * num_cores)


def committed_levels(opstate, num_cores):
    """lc[c] and kc[r]: committed levels, a faulted core at its ceiling."""
    level = [opstate["ceiling"][c]
             if opstate["core_fault"][c]
             or opstate["rail_fault"][c // CORES_PER_RAIL]
             else opstate["committed"][c] for c in range(num_cores)]
    rail = [max(level[c] for c in cores) for cores in rail_members(num_cores)]
    return level, rail


# Demand pass and scan


def demand_pass(cfg, activity, temp, limits, opstate, power, previous_power,
                pol_class):
    """Demand values of every core, as the demand pass leaves them.

    ``cfg`` and ``activity`` come from the commit, ``temp`` and ``limits``
    from the last budget.valid, ``power`` and ``previous_power`` are pw and
    pwp, and ``pol_class`` is read when the pass starts.
    """
    pricer = Pricer(cfg)
    num_cores = len(activity)
    committed, rail_committed = committed_levels(opstate, num_cores)
    rail_top = [max(limits.ceiling[c] for c in cores)
                for cores in rail_members(num_cores)]
    entries = []
    for c in range(num_cores):
        r = c // CORES_PER_RAIL
        kf = limits.rail_floor[r]
        kc = rail_committed[r]
        top = limits.ceiling[c]
        bottom = limits.floor[c]

        def price(level, rail_level, c=c):
            return pricer.price(activity[c], temp[c], level, rail_level)

        # Present level and its neighbours at the rail's present voltage
        held = min(max(committed[c], bottom), top)
        raised = min(held + 1, top)
        cut = max(max(held - 1, 0), bottom)
        # Demand at the capped ceiling, at the rail's highest ceiling
        if limits.active[c]:
            demand = price(top, max(rail_top[r], kf))
        else:
            demand = price(bottom, kf)
        floor = price(bottom, kf)
        hold = price(held, max(held, kf, kc))
        up = price(raised, max(raised, kf, kc))
        down = price(cut, max(cut, kf, kc))

        h = max(demand - floor, 0)
        hh = max(hold - floor, 0)
        hu = max(up - floor, 0)
        hd = max(down - floor, 0)
        entries.append({
            "no_lift": (limits.active[c] and held < top
                        and max(raised, kf, kc) == max(held, kf, kc)),
            "demand": h,
            "hold": hh,
            "raise": hu,
            "cost": max(hu - hh, 0),
            "saving": max(hh - hd, 0),
            "gradient": power[c] - previous_power[c],
            "power": power[c],
            "can_raise": limits.active[c] and held < top,
            "can_cut": limits.active[c] and held > bottom,
            "class_id": pol_class[c],
            "ceiling": top,
        })
    return entries


def newton_recip(total):
    """recip(H) = (y2, n): table seed and two Newton steps."""
    if total <= 0:
        return 0, 0
    shift = total.bit_length() - 1
    mantissa = total << (29 - shift)
    x = (mantissa >> 14) + 1
    y = (1 << 22) // (33 + ((mantissa >> 24) & 0x1F))
    for _ in range(2):
        p = ((x * y) >> 16) + 1
        y = (y * ((1 << 17) - p)) >> 16
    return y, shift


def check_recip():
    """Check y2 <= 2^46 / m for every m, from the 2^15 values of m >> 14.

    Returns (faults, largest y2, largest gap below 2^46 / m).
    """
    faults = []
    largest = 0
    gap = 0
    for top in range(1 << 15, 1 << 16):
        # Any H with this m >> 14 gives the same y2
        y, _ = newton_recip(top << 14)
        largest = max(largest, y)
        low = top << 14
        high = low + (1 << 14) - 1
        if y * high > 1 << 46:
            faults.append(top)
        gap = max(gap, (1 << 46) // low - y)
    return faults, largest, gap


def rank(keys):
    """Count of cores before each core in ascending key order."""
    order = sorted(range(len(keys)), key=lambda c: keys[c])
    result = [0] * len(keys)
    for position, core in enumerate(order):
        result[core] = position
    return result, order


def demand_scan(entries):
    """Bank written by the scan from the demand pass."""
    num_cores = len(entries)
    h = [e["demand"] for e in entries]
    cls = [e["class_id"] for e in entries]
    pw = [e["power"] for e in entries]
    gr = [e["gradient"] for e in entries]
    ua = [e["can_raise"] for e in entries]
    da = [e["can_cut"] for e in entries]
    cost = [e["cost"] for e in entries]
    saving = [e["saving"] for e in entries]
    rail = [c // CORES_PER_RAIL for c in range(num_cores)]

    # Water keys
    equal_key = []
    priority_key = []
    rail_key = []
    for c in range(num_cores):
        equal_key.append(sum(min(h[j], h[c]) for j in range(num_cores)))
        priority_key.append(
            sum(h[j] for j in range(num_cores) if cls[j] < cls[c])
            + sum(min(h[j], h[c]) for j in range(num_cores)
                  if cls[j] == cls[c]))
        rail_key.append(sum(min(h[j], h[c]) for j in range(num_cores)
                            if rail[j] == rail[c]))

    # Ranks and raise prefix keys
    power_rank, power_order = rank(
        [(not ua[c], pw[c], c) for c in range(num_cores)])
    power_cut_rank, _ = rank([(da[c], pw[c], c) for c in range(num_cores)])
    gradient_rank, gradient_order = rank(
        [(not ua[c], gr[c], pw[c], c) for c in range(num_cores)])
    gradient_cut_rank, _ = rank(
        [(da[c], gr[c], pw[c], c) for c in range(num_cores)])

    def prefix(order):
        keys = [0] * num_cores
        running = 0
        for c in order:
            running += cost[c]
            keys[c] = running
        return keys

    # Savings of the cores after each core in a cut order
    def suffix(ranks):
        keys = [0] * num_cores
        running = 0
        for c in sorted(range(num_cores), key=lambda j: -ranks[j]):
            keys[c] = running
            running += saving[c]
        return keys

    # Held rail sums and the cheapest raise that lifts no rail
    num_rails = (num_cores + CORES_PER_RAIL - 1) // CORES_PER_RAIL
    rail_hold = [sum(entries[c]["hold"] for c in range(num_cores)
                     if rail[c] == r) for r in range(num_rails)]
    cheapest = min([cost[c] for c in range(num_cores)
                    if entries[c]["no_lift"]], default=(1 << POWER_W) - 1)

    demand_total = sum(h)
    recip, shift = newton_recip(demand_total)
    bank = {
        "demand": h,
        "hold": [e["hold"] for e in entries],
        "raise": [e["raise"] for e in entries],
        "saving": [e["saving"] for e in entries],
        "can_raise": ua,
        "can_cut": da,
        "class_id": cls,
        "ceiling": [e["ceiling"] for e in entries],
        "equal_key": equal_key,
        "priority_key": priority_key,
        "rail_key": rail_key,
        "power_key": prefix(power_order),
        "gradient_key": prefix(gradient_order),
        "power_rank": power_rank,
        "power_cut_rank": power_cut_rank,
        "gradient_rank": gradient_rank,
        "gradient_cut_rank": gradient_cut_rank,
        "power_cut_key": suffix(power_cut_rank),
        "gradient_cut_key": suffix(gradient_cut_rank),
        "demand_total": demand_total,
        "hold_total": sum(e["hold"] for e in entries),
        "rail_hold": rail_hold,
        "cheapest_raise": cheapest,
        "recip": recip,
        "shift": shift,
    }
    for name in ("equal_key", "priority_key", "rail_key", "power_key",
                 "gradient_key"):
        if max(bank[name]) >= 1 << KEY_W:
            raise ValueError(f"{name} above {KEY_W} bits")
    return bank


def empty_bank(num_cores):
    """Bank in force after reset."""
    zeros = [0] * num_cores
    return {
        "demand": zeros, "hold": zeros, "raise": zeros, "saving": zeros,
        "can_raise": [False] * num_cores, "can_cut": [False] * num_cores,
        "class_id": zeros, "ceiling": zeros, "equal_key": zeros, "priority_key": zeros,
        "rail_key": zeros, "power_key": zeros, "gradient_key": zeros,
        "power_rank": zeros, "power_cut_rank": zeros,
        "gradient_rank": zeros, "gradient_cut_rank": zeros,
        "power_cut_key": zeros, "gradient_cut_key": zeros,
        "demand_total": 0, "hold_total": 0,
        "rail_hold": [0] * ((num_cores + CORES_PER_RAIL - 1)
                            // CORES_PER_RAIL),
        "cheapest_raise": (1 << POWER_W) - 1, "recip": 0, "shift": 0,
    }


# Shares


def share(amount, count):
    """q(x, m) with the allocator's rounded-down reciprocal."""
    if count == 0:
        return 0
    return (amount * ((1 << 17) // count)) >> 17


def water_fill(demand, keys, active, remainder, members=None, risen=None):
    """Water-filled shares of ``remainder`` among ``members``.

    A core in ``risen`` (its ceiling rose since the demand pass) takes the
    water level whatever its demand.
    """
    if members is None:
        members = range(len(demand))
    if risen is None:
        risen = [False] * len(demand)
    filled = [keys[c] <= remainder and not risen[c] for c in members]
    below = sum(demand[c] for c, full in zip(members, filled)
                if active[c] and full)
    count = sum(1 for c, full in zip(members, filled)
                if active[c] and not full)
    level = share(remainder - below, count)
    shares = {}
    for c, full in zip(members, filled):
        if full:
            shares[c] = demand[c]
        elif risen[c]:
            shares[c] = level
        else:
            shares[c] = min(demand[c], level)
    return shares


def risen_cores(limits, bank):
    """up[c]: active cores whose ceiling rose since the bank's demand pass."""
    return [limits.active[c] and limits.ceiling[c] > bank["ceiling"][c]
            for c in range(len(limits.active))]


def in_band(bank, remainder, rail_remainder, floor_price, thermal_budget):
    """Whether Power and Gradient hold every level: every budget holds at
    the present levels and the unspent grant is below the cheapest raise
    that lifts no rail."""
    held = bank["hold_total"]
    hh = bank["hold"]
    if held > remainder or remainder - held >= bank["cheapest_raise"]:
        return False
    if any(part > room for part, room in zip(bank["rail_hold"],
                                             rail_remainder)):
        return False
    return all(hh[c] == 0 or floor_price[c] + hh[c] <= thermal_budget[c]
               for c in range(len(hh)))


def from_present_levels(policy, count, bank, remainder):
    """Whether Power or Gradient took its shares from the present levels
    (a raise, a cut or the band), not from its fallback to equal share."""
    if policy not in (POLICY_POWER, POLICY_GRADIENT):
        return False
    held = bank["hold_total"]
    if held <= remainder:
        return True
    cut = cut_cores(policy, count, bank, remainder)
    saved = sum(bank["saving"][c] for c in range(len(cut)) if cut[c])
    return held - saved <= remainder


def cut_cores(policy, count, bank, remainder):
    """Cores that Power or Gradient cuts: the ``count`` last in the cut
    order, taken from the top until their savings cover the excess of the
    held prices over the remainder."""
    num_cores = len(bank["hold"])
    if policy == POLICY_POWER:
        cut_rank, cut_key = bank["power_cut_rank"], bank["power_cut_key"]
    else:
        cut_rank, cut_key = bank["gradient_cut_rank"], bank["gradient_cut_key"]
    excess = bank["hold_total"] - remainder
    return [bank["can_cut"][c] and cut_rank[c] >= num_cores - count
            and cut_key[c] < excess for c in range(num_cores)]


def moves_used(policy, fill):
    """mu: Power or Gradient, and the fill round took every raise that its
    rails let through, so the package remainder stopped none."""
    if policy not in (POLICY_POWER, POLICY_GRADIENT):
        return False
    return all(taken or not let
               for taken, let in zip(fill["accepted"], fill["rail_ok"]))


def rail_moves_used(policy, fill, reason):
    """mr[r]: Power or Gradient, rail r let through every raise of the fill
    round that it saw, and it is the binding limit of none of its cores, so
    its own budget held no core back."""
    members = rail_members(len(fill["eligible"]))
    if policy not in (POLICY_POWER, POLICY_GRADIENT):
        return [False] * len(members)
    return [all(fill["rail_ok"][c] for c in cores if fill["eligible"][c])
            and all(reason[c] != LIMIT_RAIL for c in cores)
            for cores in members]


def thermal_moves_used(policy, fill, reason):
    """mt[c]: Power or Gradient, the core's thermal budget did not stop its
    raise in the fill round, and it is not the core's binding limit."""
    num_cores = len(fill["eligible"])
    if policy not in (POLICY_POWER, POLICY_GRADIENT):
        return [False] * num_cores
    return [not (fill["before"][c] < fill["ceiling"][c]
                 and fill["up"][c] > fill["thermal_budget"][c])
            and reason[c] != LIMIT_THERMAL
            for c in range(num_cores)]


def policy_shares(policy, count, bank, active, remainder, risen=None,
                  band=False):
    """sh[c] of every core under a policy. ``band`` holds every level under
    Power and Gradient (see ``in_band``)."""
    num_cores = len(active)
    h = bank["demand"]
    if risen is None:
        risen = [False] * num_cores

    def equal():
        return water_fill(h, bank["equal_key"], active, remainder,
                          risen=risen)

    if policy in (POLICY_EQUAL, POLICY_HYBRID):
        shares = equal()
    elif policy == POLICY_PRIORITY:
        keys = bank["priority_key"]
        cls = bank["class_id"]
        filled = [keys[c] <= remainder for c in range(num_cores)]
        waiting = [cls[c] for c in range(num_cores)
                   if active[c] and not filled[c]]
        first = min(waiting) if waiting else None
        below = sum(h[c] for c in range(num_cores)
                    if active[c] and filled[c])
        level = share(remainder - below, sum(1 for c in range(num_cores)
                                             if active[c] and not filled[c]
                                             and cls[c] == first))
        shares = {}
        for c in range(num_cores):
            if filled[c]:
                shares[c] = h[c]
            elif cls[c] == first:
                shares[c] = min(h[c], level)
            else:
                shares[c] = 0
    elif policy == POLICY_DEMAND:
        total = bank["demand_total"]
        ratio = (min(remainder, total) * bank["recip"]) >> (bank["shift"]
                                                             + 1)
        shares = {c: (h[c] * ratio) >> 16 for c in range(num_cores)}
    elif policy in (POLICY_POWER, POLICY_GRADIENT):
        if policy == POLICY_POWER:
            raise_rank = bank["power_rank"]
            keys = bank["power_key"]
        else:
            raise_rank = bank["gradient_rank"]
            keys = bank["gradient_key"]
        held = bank["hold_total"]
        hh = bank["hold"]
        if held <= remainder:
            shares = {}
            for c in range(num_cores):
                up = (bank["can_raise"][c] and raise_rank[c] < count
                      and keys[c] <= remainder - held and not band)
                shares[c] = bank["raise"][c] if up else hh[c]
        else:
            cut = cut_cores(policy, count, bank, remainder)
            saved = sum(bank["saving"][c] for c in range(num_cores)
                        if cut[c])
            if held - saved <= remainder:
                shares = {c: hh[c] - bank["saving"][c] if cut[c] else hh[c]
                          for c in range(num_cores)}
            else:
                shares = equal()
    else:
        raise ValueError(f"policy {policy} is not defined")
    return [shares[c] if active[c] else 0 for c in range(num_cores)]


# Levels and the fill and trim passes


def search(low, high, budget, price):
    """Level search with strides 4 and 1, three candidates per stride."""
    for stride in (4, 1):
        chosen = low
        for j in (1, 2, 3):
            candidate = low + stride * j
            if candidate <= high and price(candidate) <= budget:
                chosen = candidate
        low = chosen
    return low


ROTATE_EVERY = 16


def rotation(allocations, num_cores):
    """Start index ``rot`` of the allocation that follows ``allocations``
    allocations since reset."""
    return (allocations // ROTATE_EVERY) % num_cores


def rail_order(rail, num_cores, rot):
    """The rail's cores in the order the fill round visits them."""
    base = rail * CORES_PER_RAIL
    size = min(CORES_PER_RAIL, num_cores - base)
    start = rot % CORES_PER_RAIL if rot // CORES_PER_RAIL == rail else 0
    return [base + (start + i) % size for i in range(size)]


def fill_round(level, rail_level, ceiling, thermal_budget, grant,
               rail_budget, price, rot, hot=None):
    """Run the fill round in place and return its terms. ``hot`` marks the
    thermally floored cores, which do not stop a lift."""
    num_cores = len(level)
    members = rail_members(num_cores)
    rail = [c // CORES_PER_RAIL for c in range(num_cores)]
    before = list(level)
    start = [price(c, level[c], rail_level[rail[c]]) for c in range(num_cores)]
    up_price = []
    volt_price = []
    for c in range(num_cores):
        k = rail_level[rail[c]]
        raised = min(level[c] + 1, TOP_LEVEL)
        up_price.append(price(c, raised, max(raised, k)))
        volt_price.append(price(c, level[c], min(k + 1, TOP_LEVEL)))
    up_delta = [max(up_price[c] - start[c], 0) for c in range(num_cores)]
    volt_delta = [max(volt_price[c] - start[c], 0) for c in range(num_cores)]
    volt_sum = [sum(volt_delta[c] for c in cores) for cores in members]

    # Candidates
    lift = [level[c] == rail_level[rail[c]] for c in range(num_cores)]
    can = [level[c] < ceiling[c] and up_price[c] <= thermal_budget[c]
           for c in range(num_cores)]
    free = [any(can[c] and not lift[c] for c in cores) for cores in members]
    if hot is None:
        hot = [False] * num_cores
    volt_ok = [all(volt_price[c] <= thermal_budget[c] or hot[c]
                   for c in cores) for cores in members]
    eligible = [can[c] and (not lift[c] or (volt_ok[rail[c]]
                                            and not free[rail[c]]))
                for c in range(num_cores)]

    # Payers and their charges, in rail order
    payer = [False] * num_cores
    for r in range(len(members)):
        first = next((c for c in rail_order(r, num_cores, rot)
                      if eligible[c]), None)
        if first is not None and lift[first]:
            payer[first] = True
    charge = []
    for c in range(num_cores):
        if payer[c]:
            charge.append(up_delta[c] + volt_sum[rail[c]] - volt_delta[c])
        elif lift[c]:
            charge.append(max(up_price[c] - volt_price[c], 0))
        else:
            charge.append(up_delta[c])
    rail_room = [rail_budget[r] - sum(start[c] for c in cores)
                 for r, cores in enumerate(members)]
    pkg_room = grant - sum(start)

    # Rail order, then package order
    rail_ok = [False] * num_cores
    for r in range(len(members)):
        running = 0
        for c in rail_order(r, num_cores, rot):
            if eligible[c]:
                running += charge[c]
                rail_ok[c] = running <= rail_room[r]
    accepted = [False] * num_cores
    running = 0
    for i in range(num_cores):
        c = (rot + i) % num_cores
        if rail_ok[c]:
            running += charge[c]
            accepted[c] = running <= pkg_room

    # New levels, rail voltages and prices
    lifted = [any(payer[c] and accepted[c] for c in cores)
              for cores in members]
    new_price = [up_price[c] if accepted[c]
                 else volt_price[c] if lifted[rail[c]] else start[c]
                 for c in range(num_cores)]
    for c in range(num_cores):
        level[c] += accepted[c]
    for r in range(len(members)):
        rail_level[r] += lifted[r]
    return {
        "start": start, "up": up_price, "volt": volt_price,
        "charge": charge, "payer": payer, "eligible": eligible,
        "rail_ok": rail_ok,
        "accepted": accepted, "lifted": lifted, "price": new_price,
        "before": before, "ceiling": list(ceiling),
        "thermal_budget": list(thermal_budget),
    }


def trim_pass(level, rail_level, floor, grant, price, rot, fill):
    """Run the trim pass in place; return (prices, candidate, kept)."""
    num_cores = len(level)
    rail = [c // CORES_PER_RAIL for c in range(num_cores)]
    order = [(rot + i) % num_cores for i in range(num_cores)]
    accepted = fill["accepted"]
    prices = list(fill["price"])
    candidate = next((c for c in order if fill["rail_ok"][c]
                      and fill["payer"][c] and not accepted[c]), None)
    if candidate is None:
        return prices, None, False
    lifted_rail = rail[candidate]

    # Lowered prices at the rail's voltage and at the lifted voltage
    lowered = []
    lowered_up = []
    for c in range(num_cores):
        k = rail_level[rail[c]]
        down = max(level[c] - 1, 0)
        lowered.append(price(c, down, k))
        lowered_up.append(price(c, down, min(k + 1, TOP_LEVEL)))
    low = [c != candidate and level[c] > floor[c] and not accepted[c]
           for c in range(num_cores)]
    saving = []
    for c in range(num_cores):
        if rail[c] == lifted_rail:
            saving.append(max(fill["volt"][c] - lowered_up[c], 0))
        else:
            saving.append(max(prices[c] - lowered[c], 0))
    excess = sum(prices) + fill["charge"][candidate] - grant

    # Lower cores in package order until the excess is covered
    taken = [False] * num_cores
    running = 0
    for c in order:
        if low[c]:
            taken[c] = running < excess
            running += saving[c]
    total = sum(saving[c] for c in range(num_cores) if taken[c])
    keep = total >= excess and total < fill["charge"][candidate]
    if not keep:
        return prices, candidate, False

    level[candidate] += 1
    rail_level[lifted_rail] += 1
    for c in range(num_cores):
        if c == candidate:
            prices[c] = fill["up"][c]
        elif rail[c] == lifted_rail:
            prices[c] = lowered_up[c] if taken[c] else fill["volt"][c]
        elif taken[c]:
            prices[c] = lowered[c]
        if taken[c]:
            level[c] -= 1
    return prices, candidate, True


# Allocation


def allocate(cfg, activity, temp, caps, opstate, grant, rail_budget,
             thermal_budget, rot=0, bank=None, policy=POLICY_EQUAL,
             count=1, wake=None, committed=True):
    """One allocation, to the bit.

    Budgets are in 2^-16 W and temperatures in 0.25 C codes, and core c
    sits on rail c // 8.

    cfg:       tables of the commit in use, and the software limits
    activity:  a[c] from ``commit_terms``
    temp:      temperature per core latched at budget.valid
    caps:      (thermal, droop, idle) caps per core
    opstate:   dict with ``ceiling``, ``core_fault`` per core and
               ``rail_fault`` per rail
    bank:      demand bank in force (``demand_scan``); None builds one from
               this allocation's own inputs
    count:     pol_count as written; it is clamped to the core count
    wake:      wk[c] from ``commit_terms``; None lets every core set its
               rail's voltage
    committed: False for an allocation before the first commit
    Returns a dict with ``level``, ``budget``, ``reason`` per core, the
    floored and saturated flags and the terms that tests print.
    """
    num_cores = len(activity)
    num_rails = len(rail_budget)
    members = rail_members(num_cores)
    rail = [c // CORES_PER_RAIL for c in range(num_cores)]
    count = min(count, num_cores)
    limits = core_limits(cfg, caps, opstate, num_cores)
    ceiling, floor = limits.ceiling, limits.floor
    keep = limits.rail_floor
    active = limits.active

    if not committed:
        return {
            "level": list(floor),
            "budget": [0] * num_cores,
            "reason": [LIMIT_NONE] * num_cores,
            **empty_flags(num_cores, num_rails),
            "price": [0] * num_cores,
            "trim": None,
        }

    pricer = Pricer(cfg)

    def price(core, level, rail_level):
        return pricer.price(activity[core], temp[core], level, rail_level)

    if bank is None:
        entries = demand_pass(cfg, activity, temp, limits, opstate,
                              [0] * num_cores, [0] * num_cores,
                              [0] * num_cores)
        bank = demand_scan(entries)
    if wake is None:
        wake = [False] * num_cores

    # Floor prices and remainders
    floor_price = [price(c, floor[c], keep[rail[c]]) for c in range(num_cores)]
    floor_sum = sum(floor_price)
    rail_floor = [sum(floor_price[c] for c in cores) for cores in members]
    remainder = grant - floor_sum
    rail_remainder = [rail_budget[r] - rail_floor[r] for r in range(num_rails)]

    # Shares of the package and of every rail
    risen = risen_cores(limits, bank)
    water = risen if policy in (POLICY_EQUAL, POLICY_HYBRID) else None
    band = policy in (POLICY_POWER, POLICY_GRADIENT) and in_band(
        bank, remainder, rail_remainder, floor_price, thermal_budget)
    pkg_share = policy_shares(policy, count, bank, active, remainder, water,
                              band)
    rail_share = [0] * num_cores
    for r, cores in enumerate(members):
        filled = water_fill(bank["demand"], bank["rail_key"], active,
                            rail_remainder[r], cores, water)

        # Keep no share below the held share inside the band
        if band:
            filled = {c: max(filled[c], bank["hold"][c]) for c in cores}
        for c in cores:
            rail_share[c] = filled[c] if active[c] else 0

    # Core budgets and their binding limits
    core_shift = num_cores.bit_length() - 1
    limits_of = []
    budget = []
    for c in range(num_cores):
        r = rail[c]
        if floor_sum <= grant:
            pkg = floor_price[c] + pkg_share[c]
        else:
            pkg = min(floor_price[c], grant >> core_shift)
        if rail_floor[r] <= rail_budget[r]:
            rl = floor_price[c] + rail_share[c]
        else:
            rl = min(floor_price[c], rail_budget[r] >> 3)
        pkg = sat(pkg)
        rl = sat(rl)
        limits_of.append((thermal_budget[c], rl, pkg))
        budget.append(min(pkg, rl, thermal_budget[c]))

    # Levels at own voltage. Shares priced at the present levels search at
    # the voltage the rail keeps from now on, its present voltage lowered to
    # its highest ceiling; other shares at the floors' voltage.
    now = list(keep)
    if from_present_levels(policy, count, bank, remainder):
        _, present = committed_levels(opstate, num_cores)
        highest = [max(ceiling[c] for c in cores) for cores in members]
        now = [max(keep[r], min(present[r], highest[r]))
               for r in range(num_rails)]
    own = [search(floor[c], ceiling[c], budget[c],
                  lambda lvl, c=c: price(c, lvl, max(lvl, now[rail[c]])))
           for c in range(num_cores)]

    # The rail's planned voltage
    planned = []
    for r, cores in enumerate(members):
        setters = [c for c in cores if not wake[c]] or cores
        planned.append(max([keep[r]] + [own[c] for c in setters]))

    # Rail voltage as high as the rail's budgets, with an equal part of the
    # grant that no budget took, pay for every core at it
    hot = [floor_price[c] > thermal_budget[c] for c in range(num_cores)]
    rail_budget_sum = [sum(max(budget[c], floor_price[c]) for c in cores)
                       for cores in members]
    rail_shift = num_rails.bit_length() - 1
    unspent = max(grant - sum(rail_budget_sum), 0) >> rail_shift
    extra = [min(unspent, max(rail_budget[r] - rail_budget_sum[r], 0))
             for r in range(num_rails)]
    def pick(c, k):
        """Level and price of a core at rail level k, one level lower where
        it no longer fits its budget there."""
        chosen = min(own[c], k)
        value = price(c, chosen, k)
        if value <= budget[c] or chosen <= floor[c]:
            return chosen, value
        return chosen - 1, price(c, chosen - 1, k)

    rail_level = []
    for r, cores in enumerate(members):
        rail_sum = rail_budget_sum[r] + extra[r]

        def fits(k, cores=cores, rail_sum=rail_sum):
            prices = [pick(c, k)[1] for c in cores]
            return sum(prices) <= rail_sum and all(
                value <= thermal_budget[c] or hot[c]
                for c, value in zip(cores, prices))

        rail_level.append(search(keep[r], planned[r], 0,
                                 lambda k, fits=fits: 0 if fits(k) else 1))
    level = []
    for c in range(num_cores):
        r = rail[c]
        if rail_level[r] > keep[r]:
            level.append(pick(c, rail_level[r])[0])
        else:
            level.append(min(own[c], keep[r]))
    searched = list(level)
    searched_rail = list(rail_level)

    # Fill round, then the trim pass
    fill = fill_round(level, rail_level, ceiling, thermal_budget, grant,
                      rail_budget, price, rot, hot)
    final_price, candidate, kept = trim_pass(level, rail_level, floor, grant,
                                             price, rot, fill)
    first_price = fill["start"]

    # Budgets out, with the output guard
    spend = [min(final_price[c],
                 sat(budget[c] + max(final_price[c] - first_price[c], 0)),
                 thermal_budget[c]) for c in range(num_cores)]
    fallback = [min(thermal_budget[c], grant >> core_shift,
                    rail_budget[rail[c]] >> 3) for c in range(num_cores)]
    pkg_fits = sum(spend) <= grant
    rail_fits = [sum(spend[c] for c in cores) <= rail_budget[r]
                 for r, cores in enumerate(members)]
    out_budget = [spend[c] if pkg_fits and rail_fits[rail[c]]
                  else min(spend[c], fallback[c]) for c in range(num_cores)]

    # Binding limits, ties to the narrower scope
    bound = []
    for therm, rl, pkg in limits_of:
        smallest = min(therm, rl, pkg)
        if therm == smallest:
            bound.append(LIMIT_THERMAL)
        elif rl == smallest:
            bound.append(LIMIT_RAIL)
        else:
            bound.append(LIMIT_PACKAGE)

    # Reasons and flags
    reason = []
    for c in range(num_cores):
        if level[c] == ceiling[c]:
            reason.append(LIMIT_NONE)
        elif level[c] == floor[c] and final_price[c] > budget[c]:
            reason.append(LIMIT_FLOOR)
        else:
            reason.append(bound[c])
    # A core at its effective ceiling has nothing to spend. A core priced at
    # wake activity below its ceiling can still take more.
    at_top = [level[c] == ceiling[c] for c in range(num_cores)]

    # Scopes whose budgets refused no raise under Power and Gradient
    used = moves_used(policy, fill)
    return {
        "level": level,
        "budget": out_budget,
        "reason": reason,
        "pkg_floored": floor_sum > grant,
        "rail_floored": [rail_floor[r] > rail_budget[r]
                         for r in range(num_rails)],
        "thermal_floored": [floor_price[c] > thermal_budget[c]
                            for c in range(num_cores)],
        "pkg_saturated": all(at_top) and sum(final_price) <= grant,
        "pkg_moves_used": used,
        "rail_moves_used": rail_moves_used(policy, fill, reason),
        "thermal_moves_used": thermal_moves_used(policy, fill, reason),
        "rail_saturated": [all(at_top[c] for c in cores)
                           and sum(final_price[c] for c in cores)
                           <= rail_budget[r]
                           for r, cores in enumerate(members)],
        "thermal_saturated": [at_top[c]
                              and final_price[c] <= thermal_budget[c]
                              for c in range(num_cores)],
        "pkg_priced": sum(final_price),
        "rail_priced": [sum(final_price[c] for c in cores)
                        for cores in members],
        "thermal_priced": list(final_price),
        "price": final_price,
        "floor_price": floor_price,
        "rail_floor_price": rail_floor,
        "share": pkg_share,
        "band": band,
        "bound": bound,
        "own": own,
        "planned": planned,
        "rail_voltage": searched_rail,
        "present_voltage": now,
        "rail_extra": extra,
        "core_budget": budget,
        "searched": searched,
        "fill_eligible": fill["eligible"],
        "fill_rail_ok": fill["rail_ok"],
        "fill_accepted": fill["accepted"],
        "trim": candidate if kept else None,
    }


# Predictor


def price_bound(cfg, levels, priced, rail_levels=None):
    """Bound on a held window's estimate against its allocation's price
    ``priced`` (pkg_priced), in 2^-16 W: 2 % of the price, and for every
    core 4 codes and 3 codes of act_unit priced at the core's level and its
    rail's voltage. ``rail_levels`` None takes each rail's highest level."""
    pricer = Pricer(cfg)
    total = priced // 50
    for r, cores in enumerate(rail_members(len(levels))):
        k = max(levels[c] for c in cores) if rail_levels is None \
            else rail_levels[r]
        for c in cores:
            fs = (cfg.level_freq[levels[c]] * pricer.scale[k]) >> 14
            total += 4 + ((3 * fs) >> 12)
    return total


def predict(cfg, activity, temp, window_level, window_freq, committed,
            recip, num_rails, rail_committed=None, window_scale=None,
            window_vavg=None):
    """Predictor deltas from the window's levels to the committed levels.

    The window's price of a core takes its frequency in the window
    (``window_freq``, the bank's ``favg``, which counts clock-gated cycles at
    the level in force) in place of its closing level's frequency, because
    the measured power holds the window's average.
    ``committed`` already holds the ceiling of a faulted core.
    ``rail_committed`` gives the committed rail level kc[r] where it was
    sampled apart from the cores' levels; None takes the maximum over the
    rail. ``window_scale`` and ``window_vavg`` are the window's own rail
    scale S and average voltage Vavg of every rail (the estimator's
    ``rail_scale`` and ``rail_vavg``), at which the window's term is priced;
    None prices it at the table voltage of the rail's closing level.
    Returns (pkg_pred_delta in 2^-16 W, rail_pred_delta per rail in
    2^-16 A).
    """
    pricer = Pricer(cfg)
    num_cores = len(activity)
    pkg_delta = 0
    rail_delta = []
    for r in range(num_rails):
        members = range(r * CORES_PER_RAIL,
                        min((r + 1) * CORES_PER_RAIL, num_cores))
        rail_window = max(window_level[c] for c in members)
        if rail_committed is None:
            kc = max(committed[c] for c in members)
        else:
            kc = rail_committed[r]
        def window_price(c, r=r, rail_window=rail_window):
            if window_scale is None:
                return pricer.price(activity[c], temp[c], window_level[c],
                                    rail_window, window_freq[c])
            return pricer.price_window(activity[c], temp[c], window_freq[c],
                                       window_scale[r], window_vavg[r])

        delta = sum(pricer.price(activity[c], temp[c], committed[c], kc)
                    - window_price(c) for c in members)
        pkg_delta += delta
        scaled = sat((abs(delta) * recip[r]) >> 20, 27)
        rail_delta.append(-scaled if delta < 0 else scaled)
    return pkg_delta, rail_delta


@dataclass
class AllocatorJobs:
    """Job lengths of the allocator in cycles, each from its first cycle to
    its last, and the scan's length from its start to the complete shadow
    bank."""

    prep: int
    alloc: int
    pred: int
    demand: int
    scan: int
    restart: int = 8


def allocator_jobs(num_cores, num_rails, alloc_len=None, demand_len=None,
                   scan_len=None):
    """Job lengths of the allocator: commit work, allocation, predictor,
    demand pass and scan. A length given overrides the design's."""
    price_latency = 8
    share_latency = 10
    core_bits = num_cores.bit_length() - 1
    local_bits = (num_cores // num_rails).bit_length() - 1
    prep = num_rails + 3
    pred = num_rails + price_latency + core_bits + 6
    if alloc_len is None:
        alloc_len = (69 + 5 * num_rails + 5 * core_bits + local_bits
                     + max(2 * num_rails, 14) + share_latency)
    if demand_len is None:
        demand_len = 2 * num_rails + 12
    if scan_len is None:
        scan_len = num_cores + 3
    return AllocatorJobs(prep, alloc_len, pred, demand_len, scan_len,
                         price_latency)


@dataclass
class AllocatorTimeline:
    """Cycles of every job the allocator ran.

    ``preps`` are (first, last) cycles of the commit work. ``allocs`` maps
    each capping result cycle to (first cycle, target.valid cycle).
    ``publishes`` are (pred_valid cycle, first cycle of the predictor run).
    ``demands`` are (first cycle of the run, scan start, swap cycle), with
    None for a swap that had not come by the end. ``abandoned`` are the
    capping results whose allocation a newer result stopped.
    """

    preps: list = field(default_factory=list)
    allocs: dict = field(default_factory=dict)
    abandoned: list = field(default_factory=list)
    publishes: list = field(default_factory=list)
    demands: list = field(default_factory=list)

    def swap_before(self, cycle):
        """Index of the demand run whose bank is in force in ``cycle``."""
        index = None
        for i, (_, _, swap) in enumerate(self.demands):
            if swap is not None and swap < cycle:
                index = i
        return index

    def prep_before(self, cycle):
        """Index of the latest commit work that ended before ``cycle``."""
        index = None
        for i, (_, last) in enumerate(self.preps):
            if last < cycle:
                index = i
        return index


def allocator_timeline(first, last, commits, valids, jobs):
    """Run the allocator's job order from an idle start in cycle ``first``.

    A pending commit is served first, then a pending allocation, then the
    predictor, then the demand pass, which waits for the scan to be idle
    with no shadow bank waiting. A capping result stops a running predictor
    or demand pass, which starts again after the allocation. No job but the
    commit work starts in the cycle of a capping result. A capping result
    during an allocation, before its last cycle, abandons it, and the
    allocation of the new result starts no sooner than ``jobs.restart``
    cycles after the result. The scan starts in the cycle after the demand
    pass ends, and its bank is in force from the first cycle, ``jobs.scan``
    cycles or more after the start, in which no capping result, pending
    allocation or allocation holds it.
    """
    commits = set(commits)
    valids = sorted(valids)
    valid_set = set(valids)
    timeline = AllocatorTimeline()
    state = "idle"
    step = 0
    run_start = None
    serving = None
    latest_valid = None
    prep_pending = alloc_pending = pred_pending = demand_pending = False
    restart_at = first
    scan_start = None
    scan_active = False
    cycle = first
    horizon = (last + jobs.prep + 2 * jobs.alloc + 2 * jobs.pred
               + 2 * jobs.demand + jobs.scan + 4)
    while cycle < horizon:
        done = cycle in commits
        valid = cycle in valid_set
        if valid:
            latest_valid = cycle
        hold = alloc_pending or valid or state == "alloc"

        # Scan: the bank swaps once complete and not held
        if scan_active and cycle >= scan_start + jobs.scan and not hold:
            timeline.demands[-1] = timeline.demands[-1][:2] + (cycle,)
            scan_active = False
            scan_idle = False
        else:
            scan_idle = not scan_active

        next_prep = prep_pending or done
        next_alloc = alloc_pending or valid
        next_pred = pred_pending
        next_demand = demand_pending
        next_state = state
        next_step = step + 1
        if state == "idle":
            next_step = 0
            if prep_pending:
                next_prep = done
                next_state = "prep"
                run_start = cycle + 1
            elif valid:
                pass
            elif alloc_pending:
                if cycle + 1 >= restart_at:
                    next_alloc = False
                    next_state = "alloc"
                    serving = latest_valid
                    run_start = cycle + 1
            elif pred_pending:
                next_pred = False
                next_state = "pred"
                run_start = cycle + 1
            elif demand_pending and scan_idle:
                next_demand = False
                next_state = "demand"
                run_start = cycle + 1
        elif state == "prep":
            if step == jobs.prep - 1:
                timeline.preps.append((run_start, cycle))
                next_pred = True
                next_demand = jobs.demand > 0
                next_state = "idle"
        elif state in ("pred", "demand"):
            if alloc_pending or valid:
                if state == "pred":
                    next_pred = True
                else:
                    next_demand = True
                next_state = "idle"
            elif state == "pred" and step == jobs.pred - 1:
                timeline.publishes.append((cycle + 1, run_start))
                next_state = "idle"
            elif state == "demand" and step == jobs.demand - 1:
                scan_start = cycle + 1
                scan_active = True
                timeline.demands.append((run_start, scan_start, None))
                next_state = "idle"
        elif state == "alloc":
            if step == jobs.alloc - 1:
                timeline.allocs[serving] = (run_start, cycle + 1)
                next_state = "idle"
            elif valid:
                timeline.abandoned.append(serving)
                restart_at = cycle + jobs.restart
                next_state = "idle"
        if next_state != state:
            next_step = 0
        state, step = next_state, next_step
        prep_pending, alloc_pending = next_prep, next_alloc
        pred_pending, demand_pending = next_pred, next_demand
        cycle += 1
        if cycle >= last and state == "idle" and not scan_active and not (
                prep_pending or alloc_pending or pred_pending
                or demand_pending):
            break
    return timeline


def allocator_schedule(first, last, commits, valids, jobs):
    """Predictor publishes and target cycles of the allocator's job order.

    Returns (publishes, targets): each publish is (cycle of pred_valid,
    first cycle of the predictor run that published), and ``targets`` maps
    each capping result cycle to the cycle of its target.valid. ``jobs``
    is an ``AllocatorJobs``; a tuple of the first three lengths runs
    without the demand pass.
    """
    if not isinstance(jobs, AllocatorJobs):
        prep, alloc, pred = jobs
        jobs = AllocatorJobs(prep, alloc, pred, 0, 0)
    timeline = allocator_timeline(first, last, commits, valids, jobs)
    targets = {valid: target for valid, (_, target)
               in timeline.allocs.items()}
    return timeline.publishes, targets



# Sequencer state seen by the allocator


class OpStateTrace:
    """Faults and frequency ceilings over time, from the device trace.

    ``events`` are (cycle, kind, index, value) as in ``check_sequence``,
    with ``vstray`` and ``cstray`` for an acknowledge that rose while its
    request was low. ``clears`` are (cycle, 'rail' or 'core', index) for
    every cycle in which a fault clear of that channel is high. A handshake
    times out when its acknowledge has not come within the timeout, and the
    fault is seen from the cycle after the last cycle of the timeout. A
    stray acknowledge sets the fault from the cycle after it, except in the
    restart guard: an acknowledge that rises before a channel's first
    request after ``start`` (a reset) is waited out and sets no fault. An
    acknowledge held high for a full timeout in the guard does fault the
    channel, which this trace does not follow. Both faults are
    cleared from the cycle after a clear. A core's ceiling rises to every
    level requested and drops to the level acknowledged by a handshake made
    while its channel has no fault.
    """

    def __init__(self, start, end, num_cores, events, clears,
                 vreg_timeout, clk_timeout):
        self.num_cores = num_cores
        self.num_rails = (num_cores + CORES_PER_RAIL - 1) // CORES_PER_RAIL
        sets = {}
        pending = {}
        requested_once = set()

        def limit(req, begin):
            rule = vreg_timeout if req == "vreq" else clk_timeout
            return max(1, rule(begin))

        def expire(req, index, until):
            begin = pending.pop((req, index), None)
            if begin is not None and begin + limit(req, begin) <= until:
                sets.setdefault((req, index), []).append(
                    begin + limit(req, begin))

        for cycle, kind, index, _ in events:
            if kind in ("vreq", "creq"):
                expire(kind, index, cycle)
                pending[(kind, index)] = cycle
                requested_once.add((kind, index))
            elif kind in ("vack", "cack"):
                req = "vreq" if kind == "vack" else "creq"
                expire(req, index, cycle)
            elif kind in ("vstray", "cstray"):
                req = "vreq" if kind == "vstray" else "creq"
                if (req, index) in requested_once:
                    sets.setdefault((req, index), []).append(cycle + 1)
        for req, index in list(pending):
            expire(req, index, end - 1)
        self.intervals = {}
        for (req, index), times in sets.items():
            kind = "rail" if req == "vreq" else "core"
            ends = sorted(c + 1 for c, k, i in clears
                          if k == kind and i == index)
            spans = []
            for begin in sorted(times):
                stop = next((e for e in ends if e > begin), end)
                spans.append((begin, stop))
            self.intervals[(kind, index)] = spans
        self.changes = sorted({c for spans in self.intervals.values()
                               for span in spans for c in span})

        # Ceilings, from every request and every clean acknowledge
        self.ceiling_steps = [[(start, TOP_LEVEL)] for _ in range(num_cores)]
        requested = {}
        for cycle, kind, index, value in events:
            if kind == "creq":
                requested[index] = value
                now = self.ceiling_steps[index][-1][1]
                self.ceiling_steps[index].append((cycle, max(now, value)))
            elif kind == "cack" and index in requested:
                if not self.fault("core", index, cycle):
                    self.ceiling_steps[index].append(
                        (cycle + 1, requested[index]))
                del requested[index]

        # A ceiling counts only while the core or its rail has a fault
        for core, steps in enumerate(self.ceiling_steps):
            rail = core // CORES_PER_RAIL
            for when, _ in steps[1:]:
                if any(self.fault(kind, index, when + offset)
                       for kind, index in (("core", core), ("rail", rail))
                       for offset in (-2, 0, 2)):
                    self.changes.append(when)
        self.changes.sort()

    def fault(self, kind, index, cycle):
        return any(a <= cycle < b
                   for a, b in self.intervals.get((kind, index), []))

    def ceiling(self, core, cycle):
        value = TOP_LEVEL
        for when, level in self.ceiling_steps[core]:
            if when > cycle:
                break
            value = level
        return value

    def at(self, cycle):
        """Opstate fields as the allocator samples them in a cycle."""
        return {
            "ceiling": [self.ceiling(c, cycle) for c in range(self.num_cores)],
            "core_fault": [self.fault("core", c, cycle)
                           for c in range(self.num_cores)],
            "rail_fault": [self.fault("rail", r, cycle)
                           for r in range(self.num_rails)],
        }

    def changed_near(self, cycle, before, after):
        return any(cycle - before <= c <= cycle + after for c in self.changes)


def thermal_cap(temp, trip_limit, trip_level):
    """Cap of one core from its filtered temperature, without hot or
    critical."""
    return trip_level if temp >= trip_limit else TOP_LEVEL


def committed_level(target, sw_floor, sw_ceiling, cap):
    """Effective target of one core, where caps win over the floor."""
    return min(max(target, sw_floor), sw_ceiling, cap)


# Invariants


def check_budgets(grant, rail_budget, thermal_budget, budget):
    """Budgets fit the grant, every rail budget and every thermal budget."""
    faults = []
    total = sum(budget)
    if total > grant:
        faults.append(f"budgets sum to {total} above the grant {grant}")
    for r, limit in enumerate(rail_budget):
        part = sum(budget[r * CORES_PER_RAIL:(r + 1) * CORES_PER_RAIL])
        if part > limit:
            faults.append(f"rail {r} budgets sum to {part} above {limit}")
    for c, (value, limit) in enumerate(zip(budget, thermal_budget)):
        if limit is not None and value > limit:
            faults.append(f"core {c} budget {value} above its thermal "
                          f"budget {limit}")
    return faults


def check_levels(level, floor, caps):
    """Levels within floors and caps, where caps win over floors."""
    faults = []
    for c, lvl in enumerate(level):
        cap = min(cap_list[c] for cap_list in caps)
        low = min(floor[c], cap)
        if not low <= lvl <= cap:
            faults.append(f"core {c} at level {lvl} outside {low}..{cap}")
    return faults


def slew_wait(distance, slew_step, settle):
    """Shortest slew wait of a regulator step of ``distance`` codes."""
    step = max(slew_step, 1)
    return -(-distance * SLEW_UNIT // step) + settle


def check_sequence(events, op_vmin, num_cores, slew_step, settle):
    """Order of regulator and clock steps in an event trace.

    ``events`` are (cycle, kind, index, value) tuples in time order, with
    kind one of ``vreq`` (rail, code), ``vack`` (rail), ``creq`` (core,
    level), ``cack`` (core) and ``reset``, and stray acknowledges are
    passed over. A frequency raise must find its rail at or above the
    level's minimum voltage, with the slew wait of the last voltage step
    over. A voltage decrease must find every core of the rail acknowledged
    at or below a level the new code serves.
    """
    num_rails = (num_cores + CORES_PER_RAIL - 1) // CORES_PER_RAIL
    faults = []
    rail_code = [None] * num_rails
    rail_before = [0] * num_rails
    rail_pending = [None] * num_rails
    rail_ready_at = [0] * num_rails
    core_level = [TOP_LEVEL] * num_cores
    core_pending = [None] * num_cores
    for cycle, kind, index, value in events:
        if kind == "reset":
            rail_code = [None] * num_rails
            rail_before = [0] * num_rails
            rail_pending = [None] * num_rails
            core_level = [TOP_LEVEL] * num_cores
            core_pending = [None] * num_cores
        elif kind == "vreq":
            rail_pending[index] = value
            members = range(index * CORES_PER_RAIL,
                            min((index + 1) * CORES_PER_RAIL, num_cores))
            if rail_code[index] is not None and value < rail_code[index]:
                for c in members:
                    need = core_level[c]
                    if core_pending[c] is not None:
                        need = max(need, core_pending[c])
                    if op_vmin[need] > value:
                        faults.append(f"cycle {cycle}: rail {index} lowered "
                                      f"to {value} with core {c} at level "
                                      f"{need}")
        elif kind == "vack" and rail_pending[index] is not None:
            old = rail_code[index] if rail_code[index] is not None else 0
            new = rail_pending[index]
            rail_before[index] = min(old, new)
            rail_ready_at[index] = cycle + slew_wait(abs(new - old),
                                                     slew_step, settle)
            rail_code[index] = new
            rail_pending[index] = None
        elif kind == "creq":
            rail = index // CORES_PER_RAIL
            if value > core_level[index]:
                if rail_code[rail] is None:
                    served = 0
                elif cycle < rail_ready_at[rail]:
                    served = rail_before[rail]
                else:
                    served = rail_code[rail]
                if op_vmin[value] > served:
                    faults.append(f"cycle {cycle}: core {index} raised to "
                                  f"level {value} while rail {rail} is only "
                                  f"sure of code {served}")
            core_pending[index] = value
        elif kind == "cack" and core_pending[index] is not None:
            core_level[index] = core_pending[index]
            core_pending[index] = None
    return faults
