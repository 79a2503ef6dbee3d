#!/usr/bin/env python3
"""Estimator model checks"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import msk_est_model as em  # noqa: E402

failures = []


def check(name, condition, detail=""):
    """Record and print one check."""
    status = "ok" if condition else "FAILED"
    print(f"test_est_model: {name}: {status} {detail}")
    if not condition:
        failures.append(name)


def one_core_window(counts, vforce, temp, powered=256):
    """Window of one core on one rail at a constant voltage."""
    return em.Window(counts=np.array([counts]), powered=np.array([powered]),
                     vsum=np.array([vforce * 256]),
                     v2sum=np.array([vforce * vforce * 256]),
                     temp=np.array([temp]))


def test_hand_values():
    """Compare against values worked by hand at Vref."""
    grid = np.arange(em.LEAK_ENTRIES) * 100
    bank = em.Bank(coef=[0x1000, 0x0800], leak_grid=grid, ret_frac=0)
    result = em.estimate_fixed(one_core_window([256, 512], 32768, 256), bank)

    # A = (4096 * 256 + 2048 * 512) >> 8 = 8192, S = 16384
    check("activity term", result["activity"][0] == 8192)
    check("scale at Vref", result["rail_scale"][0] == 16384)

    # Grid point k = 4, m = 2 exactly: entry 38, leak = 3800 * 256 >> 4
    check("leakage on a grid point", result["leakage"][0] == 3800 * 16)
    check("power", result["power"][0] == 8192 + 60800)

    # R = 41943040000 // 32768 = 1280000, I = P * R >> 20
    check("reciprocal", result["rail_recip"][0] == 1280000)
    check("current", result["current"][0] == (68992 * 1280000) >> 20)


def test_interpolation_floor():
    """A falling grid floors toward the lower value."""
    grid = np.zeros(em.LEAK_ENTRIES, dtype=np.int64)
    grid[0] = 100
    bank = em.Bank(coef=[0], leak_grid=grid)
    leak = em.leakage_fixed(np.array([0x4001]), np.array([0]),
                            np.array([256]), bank)
    # La = 100 + ((0 - 100) * 1 >>> 12) = 99, Lvt = 99
    check("signed floor in interpolation", leak[0] == 99 * 16)
    grid[1 * 9] = 4096
    grid[0] = 0
    bank = em.Bank(coef=[0], leak_grid=grid)
    leak = em.leakage_fixed(np.array([0x4000 + 2048]), np.array([0]),
                            np.array([256]), bank)
    check("midpoint interpolation", leak[0] == 2048 * 16)


def test_clamps_and_saturation():
    """Axis clamps, the reciprocal floor voltage and saturation."""
    grid = np.arange(em.LEAK_ENTRIES)
    bank = em.Bank(coef=[0xFFFF] * 16, leak_grid=grid, ret_frac=0)
    low = em.estimate_fixed(one_core_window([0] * 16, 5000, 0), bank)
    check("reciprocal below 10000 codes",
          low["rail_recip"][0] == 41943040000 // 10000)
    check("leakage clamp low", low["leakage"][0] == 0)
    high = em.estimate_fixed(one_core_window([0] * 16, 60000, 1023), bank)
    # vl = 0x7FFF, vi = 7, vf = 0xFFF, ti = 7, tf = 127
    la = 70 + (((79 - 70) * 0xFFF) >> 12)
    lb = 71 + (((80 - 71) * 0xFFF) >> 12)
    lvt = la + (((lb - la) * 127) >> 7)
    check("leakage clamp high", high["leakage"][0] == lvt * 16)
    full = em.estimate_fixed(one_core_window([3840] * 16, 65535, 0), bank)
    check("power saturates", full["power"][0] == (1 << 24) - 1)
    check("current saturates", full["current"][0] <= (1 << 24) - 1)


def test_retention_weight():
    """Gated cycles add the retention fraction of leakage."""
    grid = np.full(em.LEAK_ENTRIES, 4096)
    bank = em.Bank(coef=[0], leak_grid=grid, ret_frac=64)
    leak = em.leakage_fixed(np.array([32768]), np.array([300]),
                            np.array([0, 128, 256]), bank)
    # w = p + ((256 - p) * 64 >> 8): 64, 160, 256
    check("retention weight", list(leak) == [4096 * w >> 4
                                             for w in (64, 160, 256)])


def test_float_against_fixed(rng):
    """Float64 and bit-exact forms agree within their rounding."""
    worst = 0.0
    for _ in range(200):
        cores = 16
        activity = rng.integers(0, 16, (256, cores, 8))
        vforce = rng.integers(16384, 49000, (256, 2))
        powered = rng.integers(0, 2, (256, cores))
        window = em.window_from_cycles(activity * powered[:, :, None],
                                       vforce, powered,
                                       rng.integers(0, 1024, cores))
        bank = em.Bank(coef=rng.integers(0, 4096, 8),
                       leak_grid=rng.integers(0, 8192, em.LEAK_ENTRIES),
                       ret_frac=int(rng.integers(0, 256)))
        fixed = em.estimate_fixed(window, bank)
        real = em.estimate_float(window, bank)
        worst = max(worst, np.abs(fixed["power"] - real["power"]).max(),
                    np.abs(fixed["current"] - real["current"]).max())
    check("float within 0.25 % of full scale",
          worst < em.float_tolerance_lsb(),
          f"(worst {worst:.0f} LSB)")


def test_averaging_identity():
    """One mid-window change gives x (1 - x) (a1 - a2) (s1 - s2)."""
    coef = np.array([1000])
    change = 64
    activity = np.zeros((256, 1, 1), dtype=np.int64)
    activity[:change] = 3
    activity[change:] = 12
    vforce = np.zeros((256, 1), dtype=np.int64)
    vforce[:change] = 24000
    vforce[change:] = 40000
    truth = em.dynamic_truth(activity, vforce, coef)[0]
    window = em.window_from_cycles(activity, vforce, np.ones((256, 1)),
                                   [0])
    real = em.estimate_float(window, em.Bank(coef=coef))
    x = change / 256
    a1, a2 = 3000.0, 12000.0
    s1, s2 = (24000 / 32768) ** 2, (40000 / 32768) ** 2
    identity = x * (1 - x) * (a1 - a2) * (s1 - s2)
    check("product-of-averages identity",
          abs((truth - real["power"][0]) - identity) < 1e-6,
          f"({truth - real['power'][0]:.3f} vs {identity:.3f})")
    bound = em.averaging_bound(activity, vforce, coef)[0]
    check("identity within the bound", abs(identity) <= bound)


def test_unit_activity(rng):
    """Activity per clock over the window-average frequency."""
    bank = em.Bank(coef=[0x1000, 0x0800])
    # Level change late in the window: 200 cycles at 2.0, 56 at 8.0 clocks
    freq = np.zeros((256, 1), dtype=np.int64)
    freq[:200] = 2 << 12
    freq[200:] = 8 << 12
    window = em.window_from_cycles(np.zeros((256, 1, 2)), np.full((256, 1),
                                   32768), np.ones((256, 1)), [256],
                                   freq=freq)
    window.counts = np.array([[256, 512]])
    result = em.estimate_fixed(window, bank)
    # fsum = 200 * 8192 + 56 * 32768 = 3473408, Favg = 13568,
    # Q = 2^27 // 13568 = 9892, U = 8192 * 9892 >> 15 = 2473
    check("frequency sum", window.fsum[0] == 3473408)
    check("activity per clock", result["act_unit"][0] == 2473)

    # Gated cycles add no frequency, a gated window clamps the divisor
    powered = np.zeros((256, 2), dtype=np.int64)
    powered[:64, 0] = 1
    window = em.window_from_cycles(np.zeros((256, 2, 2)), np.full((256, 1),
                                   32768), powered, [0, 0],
                                   freq=np.full((256, 2), 4 << 12))
    check("gated cycles add no frequency",
          list(window.fsum) == [64 * (4 << 12), 0])
    _, recip = em.unit_terms_fixed(window)
    check("divisor clamp", list(recip) == [2 ** 27 // 4096, 2 ** 27 // 2048])

    # Clock-gated cycles add no frequency: 56 cycles at level 12 of the
    # unit-case table (1.0 + 0.9 l clocks), then 200 clock-gated cycles at
    # level 0, give the energy per clock of level 12
    table = np.array([4096 + (3686 * level) // 1 for level in range(16)])
    level = np.zeros((256, 1), dtype=np.int64)
    level[:56] = 12
    clocked = np.zeros((256, 1), dtype=np.int64)
    clocked[:56] = 1
    window = em.window_from_cycles(np.zeros((256, 1, 2)), np.full((256, 1),
                                   32768), np.ones((256, 1)), [256],
                                   freq=em.frequency_in_force(level, table),
                                   clocked=clocked)
    window.counts = np.array([[56 * 11, 0]])
    result = em.estimate_fixed(window, bank)
    check("clock-gated cycles add no frequency",
          window.fsum[0] == 56 * table[12])
    per_clock = int(result["activity"][0]) * (1 << 20) / (56 * table[12])
    check("clock-gated core priced per clock while it ran",
          abs(int(result["act_unit"][0]) - per_clock)
          <= em.unit_tolerance(per_clock),
          f"({result['act_unit'][0]} against {per_clock:.1f})")

    # Hold level 2 of the rounded unit table with the clock stopped for
    # cycles 128 to 255: favg keeps the level, act_unit takes Favg
    table = np.array([(4096 * (10 + 9 * level) + 5) // 10
                      for level in range(16)])
    level = np.full((256, 1), 2, dtype=np.int64)
    clocked = np.zeros((256, 1), dtype=np.int64)
    clocked[:128] = 1
    window = em.window_from_cycles(np.zeros((256, 1, 2)), np.full((256, 1),
                                   32768), np.ones((256, 1)), [256],
                                   freq=em.frequency_in_force(level, table),
                                   clocked=clocked)
    window.counts = np.array([[128 * 11, 0]])
    result = em.estimate_fixed(window, bank)
    check("half clock-gated window: favg is the level's frequency",
          int(result["favg"][0]) == 11469,
          f"({result['favg'][0]})")
    check("half clock-gated window: Favg from the clocked sum",
          int(result["fclocked"][0]) == 5734,
          f"({result['fclocked'][0]})")
    per_clock = int(result["activity"][0]) * (1 << 20) / (128 * 11469)
    check("half clock-gated window: act_unit per clock that ran",
          abs(int(result["act_unit"][0]) - per_clock)
          <= em.unit_tolerance(per_clock),
          f"({result['act_unit'][0]} against {per_clock:.1f})")

    # Per-cycle table lookup
    table = np.arange(16) * 4096
    level = np.tile(np.arange(16), 16)[:, None]
    check("frequency in force", (em.frequency_in_force(level, table)[:, 0]
                                 == level[:, 0] * 4096).all())

    # Float form within its bound
    worst = 0.0
    for _ in range(200):
        cores = 16
        activity = rng.integers(0, 16, (256, cores, 8))
        powered = (rng.random((256, cores)) < 0.9).astype(np.int64)
        table = rng.integers(2048, 1 << 16, 16)
        levels = rng.integers(0, 16, (256, cores))
        window = em.window_from_cycles(activity * powered[:, :, None],
                                       np.full((256, 2), 32768), powered,
                                       np.zeros(cores),
                                       freq=em.frequency_in_force(levels,
                                                                  table))
        bank = em.Bank(coef=rng.integers(0, 1 << 16, 8))
        fixed = em.estimate_fixed(window, bank)
        real = em.estimate_float(window, bank)
        keep = em.unit_checked(window, fixed)
        error = np.abs(fixed["act_unit"] - real["act_unit"])[keep]
        allowed = em.unit_tolerance(real["act_unit"])[keep]
        worst = max(worst, (error / allowed).max(initial=0.0))
    check("act_unit within its float bound", worst <= 1.0,
          f"(worst {worst:.3f} of the bound)")


def main():
    """Run every check."""
    rng = np.random.default_rng(5)
    test_hand_values()
    test_interpolation_floor()
    test_clamps_and_saturation()
    test_retention_weight()
    test_float_against_fixed(rng)
    test_averaging_identity()
    test_unit_activity(rng)
    if failures:
        print(f"test_est_model: {len(failures)} checks FAILED")
        return 1
    print("test_est_model: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
