"""Power estimator reference model"""

from dataclasses import dataclass, field

import numpy as np

# Formats
WINDOW_CYCLES = 256
CORES_PER_RAIL = 8
NUM_LEVELS = 16
ACT_MAX = 15
COUNT_W = 12
COEF_W = 16
ACTIVITY_W = 24
POWER_W = 24
CURRENT_W = 24
SCALE_W = 16
SCALE_FRAC = 14
RECIP_FRAC = 20
RECIP_VMIN = 10000
RECIP_DIVIDEND = 41943040000
VREF = 32768
VRAIL_PER_VOLT = 40000
LEAK_POINTS = 9
LEAK_ENTRIES = LEAK_POINTS * LEAK_POINTS
LEAK_VBASE = 0x4000
LEAK_VTOP = 0xBFFF
LEAK_VSTEP = 4096
LEAK_TSTEP = 128
LEAK_W = 16
RET_FRAC_W = 8
TEMP_W = 10
FREQ_W = 16
FREQ_FRAC = 12
UNIT_RECIP_W = 17
UNIT_RECIP_FRAC = 15
UNIT_FMIN = 1 << (FREQ_FRAC - 1)
UNIT_DIVIDEND = 1 << (FREQ_FRAC + UNIT_RECIP_FRAC)
LSB_PER_UNIT = 1 << 16

BUILDS = {
    "large": {"cores": 64, "rails": 8, "events": 16},
    "small": {"cores": 16, "rails": 2, "events": 8},
}


def sat(value, width):
    """Return ``min(value, 2**width - 1)`` for non-negative input."""
    return np.minimum(value, (1 << width) - 1)


def rail_of(num_cores):
    """Return the rail index of every core (core c is on rail c // 8)."""
    return np.arange(num_cores) // CORES_PER_RAIL


@dataclass
class Bank:
    """One bank of estimation tables.

    coef:            (NUM_EVENTS,) UQ0.16, 2^-16 W per event per PMU cycle
    level_freq:      (16,) UQ4.12 core clocks per PMU cycle
    leak_grid:       (81,) 2^-12 W, entry 9 k + m for voltage point k and
                     temperature point m
    ret_frac:        retention fraction in 1/256
    """

    coef: np.ndarray
    level_freq: np.ndarray = field(
        default_factory=lambda: np.zeros(NUM_LEVELS, dtype=np.int64))
    leak_grid: np.ndarray = field(
        default_factory=lambda: np.zeros(LEAK_ENTRIES, dtype=np.int64))
    ret_frac: int = 0

    def __post_init__(self):
        self.coef = np.asarray(self.coef, dtype=np.int64)
        self.level_freq = np.asarray(self.level_freq, dtype=np.int64)
        self.leak_grid = np.asarray(self.leak_grid, dtype=np.int64)
        self.ret_frac = int(self.ret_frac)
        if self.leak_grid.shape != (LEAK_ENTRIES,):
            raise ValueError("leak_grid must hold 81 entries")
        if np.any(self.coef < 0) or np.any(self.coef >= 1 << COEF_W):
            raise ValueError("coefficient out of range")
        if np.any(self.leak_grid < 0) or np.any(self.leak_grid >= 1 << LEAK_W):
            raise ValueError("leakage entry out of range")
        if not 0 <= self.ret_frac < 1 << RET_FRAC_W:
            raise ValueError("ret_frac out of range")


@dataclass
class Window:
    """Inputs of one window as the estimator sees them at the close.

    counts:   (C, E) sums of the activity samples
    powered:  (C,) powered cycles, 0 to 256
    vsum:     (R,) sum of the voltage in force over 256 cycles
    v2sum:    (R,) sum of its squares
    temp:     (C,) filtered temperature in the closing cycle
    fsum:     (C,) sum of the frequency in force over the cycles in which
              the core is powered and its clock runs, UQ4.12; None gives
              zeros
    wsum:     (C,) the same sum with clock-gated cycles counted at the level
              in force; None takes fsum, as for a clock that always runs
    """

    counts: np.ndarray
    powered: np.ndarray
    vsum: np.ndarray
    v2sum: np.ndarray
    temp: np.ndarray
    fsum: np.ndarray = None
    wsum: np.ndarray = None

    def __post_init__(self):
        self.counts = np.asarray(self.counts, dtype=np.int64)
        self.powered = np.asarray(self.powered, dtype=np.int64)
        self.vsum = np.asarray(self.vsum, dtype=np.int64)
        self.v2sum = np.asarray(self.v2sum, dtype=np.int64)
        self.temp = np.asarray(self.temp, dtype=np.int64)
        if self.fsum is None:
            self.fsum = np.zeros(self.counts.shape[0], dtype=np.int64)
        self.fsum = np.asarray(self.fsum, dtype=np.int64)
        if self.wsum is None:
            self.wsum = self.fsum
        self.wsum = np.asarray(self.wsum, dtype=np.int64)


def frequency_in_force(level, freq_table):
    """Per-cycle frequency of each core's level, UQ4.12.

    level:       (256, C) level in force
    freq_table:  (256, 16) table active in each cycle, or (16,)
    """
    level = np.asarray(level, dtype=np.int64)
    table = np.asarray(freq_table, dtype=np.int64)
    if table.ndim == 1:
        return table[level]
    return np.take_along_axis(table, level, axis=1)


def window_from_cycles(activity, vforce, powered, temp_close, freq=None,
                       clocked=None):
    """Build a ``Window`` from per-cycle inputs.

    activity:    (256, C, E) activity samples, 0 to 15
    vforce:      (256, R) rail voltage in force, rail codes
    powered:     (256, C) 1 while the core is powered
    temp_close:  (C,) filtered temperature in the closing cycle
    freq:        (256, C) frequency in force, UQ4.12, or None
    clocked:     (256, C) 1 while the core's clock runs (core_clk_en), or
                 None for a clock that always runs; a clock-gated cycle
                 adds no frequency to fsum and the level's to wsum
    """
    activity = np.asarray(activity, dtype=np.int64)
    vforce = np.asarray(vforce, dtype=np.int64)
    powered = np.asarray(powered, dtype=np.int64)
    if activity.shape[0] != WINDOW_CYCLES or vforce.shape[0] != WINDOW_CYCLES:
        raise ValueError("a window has 256 cycles")
    fsum = None
    wsum = None
    if freq is not None:
        freq = np.asarray(freq, dtype=np.int64)
        running = powered
        if clocked is not None:
            running = powered * np.asarray(clocked, dtype=np.int64)
        fsum = (freq * running).sum(axis=0)
        wsum = (freq * powered).sum(axis=0)
    return Window(counts=activity.sum(axis=0),
                  powered=powered.sum(axis=0),
                  vsum=vforce.sum(axis=0),
                  v2sum=(vforce * vforce).sum(axis=0),
                  temp=np.asarray(temp_close, dtype=np.int64),
                  fsum=fsum, wsum=wsum)


def act_unit_steady(activity, freq):
    """act_unit of a fully powered window spent at one frequency, UQ4.12."""
    activity = np.asarray(activity, dtype=np.int64)
    recip = UNIT_DIVIDEND // np.maximum(np.asarray(freq, dtype=np.int64),
                                        UNIT_FMIN)
    return sat((activity * recip) >> UNIT_RECIP_FRAC, ACTIVITY_W)


def unit_terms_fixed(window):
    """Return (Favg, Q) per core, bit-exact."""
    fclocked = window.fsum >> 8
    recip = UNIT_DIVIDEND // np.maximum(fclocked, UNIT_FMIN)
    return fclocked, recip


def rail_terms_fixed(window):
    """Return (Vavg, S, R) per rail, bit-exact."""
    vavg = window.vsum >> 8
    scale = sat(window.v2sum >> 24, SCALE_W)
    recip = RECIP_DIVIDEND // np.maximum(vavg, RECIP_VMIN)
    return vavg, scale, recip


def leakage_fixed(vavg_core, temp, powered, bank):
    """Return per-core leakage in 2^-16 W, bit-exact.

    vavg_core is the window-average voltage of each core's rail.
    """
    grid = bank.leak_grid
    vl = np.minimum(np.maximum(vavg_core, LEAK_VBASE), LEAK_VTOP) - LEAK_VBASE
    vi = (vl >> 12) & 0x7
    vf = vl & 0xFFF
    ti = (temp >> 7) & 0x7
    tf = temp & 0x7F
    l00 = grid[vi * LEAK_POINTS + ti]
    l01 = grid[vi * LEAK_POINTS + ti + 1]
    l10 = grid[(vi + 1) * LEAK_POINTS + ti]
    l11 = grid[(vi + 1) * LEAK_POINTS + ti + 1]
    la = l00 + (((l10 - l00) * vf) >> 12)
    lb = l01 + (((l11 - l01) * vf) >> 12)
    lvt = la + (((lb - la) * tf) >> 7)
    weight = powered + (((WINDOW_CYCLES - powered) * bank.ret_frac) >> 8)
    return (lvt * weight) >> 4


def estimate_fixed(window, bank):
    """Bit-exact estimate of one window.

    Returns a dict of int64 arrays: activity, act_unit, favg (the bank's
    window frequency, Fw), fclocked (Favg), leakage, power,
    current (per core), rail_vavg, rail_scale, rail_recip, rail_power, rail_current (per
    rail) and pkg_power (0-d).
    """
    num_cores = window.counts.shape[0]
    rails = rail_of(num_cores)
    vavg, scale, recip = rail_terms_fixed(window)

    # Dynamic term
    activity = (window.counts * bank.coef[None, :]).sum(axis=1) >> 8
    pdyn = sat((activity * scale[rails]) >> SCALE_FRAC, POWER_W)

    # Activity per clock
    fclocked, unit_recip = unit_terms_fixed(window)
    act_unit = sat((activity * unit_recip) >> UNIT_RECIP_FRAC, ACTIVITY_W)

    # Leakage and totals
    leakage = leakage_fixed(vavg[rails], window.temp, window.powered, bank)
    power = sat(pdyn + leakage, POWER_W)
    current = sat((power * recip[rails]) >> RECIP_FRAC, CURRENT_W)

    num_rails = window.vsum.shape[0]
    rail_power = np.zeros(num_rails, dtype=np.int64)
    rail_current = np.zeros(num_rails, dtype=np.int64)
    np.add.at(rail_power, rails, power)
    np.add.at(rail_current, rails, current)
    return {
        "activity": activity,
        "act_unit": act_unit,
        "favg": window.wsum >> 8,
        "fclocked": fclocked,
        "leakage": leakage,
        "power": power,
        "current": current,
        "rail_vavg": vavg,
        "rail_scale": scale,
        "rail_recip": recip,
        "rail_power": rail_power,
        "rail_current": rail_current,
        "pkg_power": np.int64(power.sum()),
    }


def leakage_float(vavg_core, temp, powered, bank):
    """Return per-core leakage in 2^-16 W from real bilinear interpolation."""
    grid = bank.leak_grid.astype(np.float64)
    v = np.clip(np.asarray(vavg_core, dtype=np.float64),
                LEAK_VBASE, LEAK_VBASE + 8 * LEAK_VSTEP)
    pos_v = (v - LEAK_VBASE) / LEAK_VSTEP
    pos_t = np.asarray(temp, dtype=np.float64) / LEAK_TSTEP
    vi = np.minimum(np.floor(pos_v).astype(np.int64), 7)
    ti = np.minimum(np.floor(pos_t).astype(np.int64), 7)
    fv = pos_v - vi
    ft = pos_t - ti
    l00 = grid[vi * LEAK_POINTS + ti]
    l01 = grid[vi * LEAK_POINTS + ti + 1]
    l10 = grid[(vi + 1) * LEAK_POINTS + ti]
    l11 = grid[(vi + 1) * LEAK_POINTS + ti + 1]
    lvt = ((1 - fv) * (1 - ft) * l00 + fv * (1 - ft) * l10
           + (1 - fv) * ft * l01 + fv * ft * l11)
    powered = np.asarray(powered, dtype=np.float64)
    weight = powered + (WINDOW_CYCLES - powered) * bank.ret_frac / 256.0
    return lvt * weight / 16.0


def estimate_float(window, bank):
    """Float64 estimate of one window, in the units of ``estimate_fixed``.

    Results are in 2^-16 W, 2^-16 A and rail codes like the bit-exact ones,
    so the two can be subtracted directly. S is the window mean of
    (V/Vref)^2, Vavg the exact mean voltage, I = P / Vavg and the activity
    per clock A over the exact mean frequency. Nothing saturates and the
    interpolation is done in reals. act_unit is inf for a core with no
    powered frequency.
    """
    num_cores = window.counts.shape[0]
    rails = rail_of(num_cores)
    vavg = window.vsum.astype(np.float64) / WINDOW_CYCLES
    scale = window.v2sum.astype(np.float64) / WINDOW_CYCLES / VREF**2
    activity = (window.counts.astype(np.float64)
                * bank.coef[None, :].astype(np.float64)).sum(axis=1) / 256.0
    pdyn = activity * scale[rails]
    leakage = leakage_float(vavg[rails], window.temp, window.powered, bank)
    power = pdyn + leakage
    volts = vavg[rails] / VRAIL_PER_VOLT
    current = power / volts
    fmean = window.fsum.astype(np.float64) / WINDOW_CYCLES / (1 << FREQ_FRAC)
    with np.errstate(divide="ignore", invalid="ignore"):
        act_unit = np.where(fmean > 0, activity / fmean, np.inf)

    num_rails = window.vsum.shape[0]
    rail_power = np.zeros(num_rails)
    rail_current = np.zeros(num_rails)
    np.add.at(rail_power, rails, power)
    np.add.at(rail_current, rails, current)
    return {
        "activity": activity,
        "act_unit": act_unit,
        "leakage": leakage,
        "power": power,
        "current": current,
        "rail_vavg": vavg,
        "rail_scale": scale * (1 << SCALE_FRAC),
        "rail_recip": (1 << RECIP_FRAC) * VRAIL_PER_VOLT / vavg,
        "rail_power": rail_power,
        "rail_current": rail_current,
        "pkg_power": power.sum(),
    }


def dynamic_truth(activity, vforce, coef):
    """Ground-truth dynamic power per core in 2^-16 W (float).

    The mean over the window of a(t) s(t), with a(t) the per-cycle activity
    term sum_e coef[e] act[t, c, e] and s(t) = (V(t)/Vref)^2 of the core's
    rail.
    """
    activity = np.asarray(activity, dtype=np.float64)
    vforce = np.asarray(vforce, dtype=np.float64)
    rails = rail_of(activity.shape[1])
    rate = activity @ np.asarray(coef, dtype=np.float64)
    scale = (vforce / VREF) ** 2
    return (rate * scale[:, rails]).mean(axis=0)


def averaging_bound(activity, vforce, coef):
    """Bound on |Pdyn - truth| per core in 2^-16 W (float).

    The product-of-averages term 0.25 max(a) (max(s) - min(s)) plus the
    rounding of the fixed-point form: the floor of S (2^-14 of A), the floor
    of A (one code times S) and the final floor.
    """
    activity = np.asarray(activity, dtype=np.float64)
    vforce = np.asarray(vforce, dtype=np.float64)
    rails = rail_of(activity.shape[1])
    rate = activity @ np.asarray(coef, dtype=np.float64)
    scale = ((vforce / VREF) ** 2)[:, rails]
    spread = scale.max(axis=0) - scale.min(axis=0)
    mean_rate = rate.mean(axis=0)
    mean_scale = scale.mean(axis=0)
    rounding = mean_rate / (1 << SCALE_FRAC) + mean_scale + 1.0
    return 0.25 * rate.max(axis=0) * spread + rounding


def to_si(value, kind="power"):
    """Convert codes to W, A or V."""
    if kind in ("power", "current"):
        return np.asarray(value, dtype=np.float64) / LSB_PER_UNIT
    if kind == "voltage":
        return np.asarray(value, dtype=np.float64) / VRAIL_PER_VOLT
    raise ValueError(kind)


FULL_SCALE_LSB = 256 * LSB_PER_UNIT
FLOAT_TOLERANCE = 0.0025
UNIT_TOLERANCE = 0.001
UNIT_TOLERANCE_CODES = 3


def unit_checked(window, fixed):
    """Cores whose act_unit the float form can check: Favg not clamped
    and no saturation."""
    favg, _ = unit_terms_fixed(window)
    return (favg >= UNIT_FMIN) & (fixed["act_unit"] < (1 << ACTIVITY_W) - 1)


def unit_tolerance(real_unit):
    """Allowed |fixed - float| of act_unit: 0.1 % of the value plus 3."""
    return UNIT_TOLERANCE * np.asarray(real_unit) + UNIT_TOLERANCE_CODES


def float_tolerance_lsb():
    """Allowed |fixed - float| in 2^-16 units: 0.25 % of 256 W or 256 A."""
    return FLOAT_TOLERANCE * FULL_SCALE_LSB


def write_tables(path, bank):
    """Write a bank as ``coef``, ``freq``, ``leak`` and ``ret`` lines with hex
    values."""
    with open(path, "w", encoding="ascii") as out:
        for index, value in enumerate(bank.coef):
            out.write(f"coef {index} {int(value):04x}\n")
        for index, value in enumerate(bank.level_freq):
            out.write(f"freq {index} {int(value):04x}\n")
        for index, value in enumerate(bank.leak_grid):
            out.write(f"leak {index} {int(value):04x}\n")
        out.write(f"ret {bank.ret_frac:02x}\n")


def read_tables(path, num_events):
    """Read a bank written by ``write_tables``."""
    coef = np.zeros(num_events, dtype=np.int64)
    freq = np.zeros(NUM_LEVELS, dtype=np.int64)
    grid = np.zeros(LEAK_ENTRIES, dtype=np.int64)
    ret = None
    seen = set()
    tables = {"coef": coef, "freq": freq, "leak": grid}
    with open(path, encoding="ascii") as source:
        for line in source:
            words = line.split()
            if not words:
                continue
            if words[0] == "ret":
                ret = int(words[1], 16)
                continue
            tables[words[0]][int(words[1])] = int(words[2], 16)
            seen.add((words[0], int(words[1])))
    expected = (num_events + NUM_LEVELS + LEAK_ENTRIES)
    if len(seen) != expected or ret is None:
        raise ValueError(f"{path}: incomplete table file")
    return Bank(coef=coef, level_freq=freq, leak_grid=grid, ret_frac=ret)
