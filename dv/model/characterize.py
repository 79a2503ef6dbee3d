#!/usr/bin/env python3
"""Estimator characterization"""

import argparse
import json
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import msk_est_model as em  # noqa: E402

TRUTH_FILE = (Path(__file__).resolve().parents[1]
              / "tests" / "cases" / "char_truth.json")


class GroundTruth:
    """Noise-free power of a core from the parameter file."""

    def __init__(self, params, num_events):
        self.params = params
        energy = np.array(params["event_energy_pj"][:num_events]) * 1e-12
        self.coef_w = energy * params["pmu_clock_hz"]
        self.leak = params["leakage"]

    def leakage(self, volts, celsius):
        """Leakage in W of a powered core."""
        leak = self.leak
        return (leak["p0_w"] * (volts / leak["v0_v"]) ** leak["v_exponent"]
                * np.exp((celsius - leak["t0_c"]) / leak["t_scale_c"]))

    def dynamic(self, counts, volts):
        """Dynamic power in W for window counts at a constant voltage."""
        scale = (volts * em.VRAIL_PER_VOLT / em.VREF) ** 2
        return (counts @ self.coef_w) / em.WINDOW_CYCLES * scale


def measure(truth, rng, value):
    """Add the measurement noise of the parameter file."""
    noise = truth.params["noise"]
    sigma = noise["relative"] * np.abs(value) + noise["absolute_w"]
    return value + rng.normal(0.0, 1.0, np.shape(value)) * sigma


def interpolation_weights(vcodes, temps):
    """Bilinear weights of the leakage interpolation, one row per point.

    Rows follow the estimator's real-valued interpolation: rail codes on the
    voltage axis and 0.25 C sensor codes on the temperature axis.
    """
    pos_v = (np.clip(vcodes, em.LEAK_VBASE, em.LEAK_VBASE + 8 * em.LEAK_VSTEP)
             - em.LEAK_VBASE) / em.LEAK_VSTEP
    pos_t = np.asarray(temps, dtype=np.float64) / em.LEAK_TSTEP
    vi = np.minimum(np.floor(pos_v).astype(np.int64), em.LEAK_POINTS - 2)
    ti = np.minimum(np.floor(pos_t).astype(np.int64), em.LEAK_POINTS - 2)
    fv = pos_v - vi
    ft = pos_t - ti
    rows = np.arange(len(vi))
    weights = np.zeros((len(vi), em.LEAK_ENTRIES))
    for dv, wv in ((0, 1.0 - fv), (1, fv)):
        for dt, wt in ((0, 1.0 - ft), (1, ft)):
            index = (vi + dv) * em.LEAK_POINTS + ti + dt
            np.add.at(weights, (rows, index), wv * wt)
    return weights


def grid_point(k, m):
    """Voltage in V and temperature in C of grid entry (k, m)."""
    volts = (em.LEAK_VBASE + k * em.LEAK_VSTEP) / em.VRAIL_PER_VOLT
    celsius = -40.0 + 0.25 * m * em.LEAK_TSTEP
    return volts, celsius


def operating_points(params, low_c, high_c):
    """Rail codes and sensor codes of the level voltages over a range."""
    volts = np.array(params["level_volts"])
    vcodes = np.rint(volts * em.VRAIL_PER_VOLT)
    step = params["leak_fit"]["t_step_codes"]
    temps = np.arange(temp_code(low_c), temp_code(high_c) + 1, step)
    vgrid, tgrid = np.meshgrid(vcodes, temps, indexing="ij")
    return vgrid.ravel(), tgrid.ravel()


def fit_points(params):
    """Points of the leakage fit and the weight of each.

    The operating region of the tests carries full weight. The wider range
    of the training windows carries a small weight, so the entries that the
    region shares with it stay close to the law.
    """
    fit = params["leak_fit"]
    inner = operating_points(params, fit["t_min_c"], fit["t_max_c"])
    outer = operating_points(params, fit["outer_t_min_c"],
                             fit["outer_t_max_c"])
    vcodes = np.concatenate([inner[0], outer[0]])
    temps = np.concatenate([inner[1], outer[1]])
    weights = np.concatenate([np.ones(len(inner[0])),
                              np.full(len(outer[0]), fit["outer_weight"])])
    return vcodes, temps, weights


def fit_leakage_grid(truth, rng, region_rng):
    """Fit the leakage grid to idle readings over the operating region.

    The readings are taken at the level voltages across the fit
    temperatures, and the entries are solved by least squares for the
    bilinear interpolation, so the interpolated leakage carries almost no
    mean error over that region. A weak pull toward readings at the grid points
    fixes the entries that the region does not reach. Entries are quantized
    to 2^-12 W.
    """
    params = truth.params
    samples = params["leak_samples_per_point"]

    # Read idle power at the grid points
    anchor = np.zeros(em.LEAK_ENTRIES)
    for k in range(em.LEAK_POINTS):
        for m in range(em.LEAK_POINTS):
            volts, celsius = grid_point(k, m)
            point_w = truth.leakage(volts, celsius)
            readings = measure(truth, rng, np.full(samples, point_w))
            anchor[k * em.LEAK_POINTS + m] = readings.mean()

    # Read idle power across the region
    vcodes, temps, weights = fit_points(params)
    region_w = truth.leakage(vcodes / em.VRAIL_PER_VOLT, temps / 4.0 - 40.0)
    readings = measure(truth, region_rng,
                       np.repeat(region_w[:, None], samples, axis=1))
    design = interpolation_weights(vcodes, temps) * weights[:, None]

    # Solve the region rows with the anchor rows
    pull = params["leak_fit"]["anchor_weight"]
    lhs = np.vstack([design, pull * np.eye(em.LEAK_ENTRIES)])
    rhs = np.concatenate([readings.mean(axis=1) * weights, pull * anchor])
    entries = np.linalg.lstsq(lhs, rhs, rcond=None)[0]
    return np.clip(np.rint(entries * 4096), 0, 0xFFFF).astype(np.int64)


def grid_error(truth, grid):
    """Leakage of the quantized grid against the law over the test region.

    Returns the errors in W, bit-exact estimate minus law, and the law.
    """
    fit = truth.params["leak_fit"]
    vcodes, temps = operating_points(truth.params, fit["t_min_c"],
                                     fit["t_max_c"])
    bank = em.Bank(coef=np.zeros(1, dtype=np.int64), leak_grid=grid)
    fixed = em.leakage_fixed(vcodes.astype(np.int64), temps.astype(np.int64),
                             np.full(len(temps), 256), bank)
    law = truth.leakage(vcodes / em.VRAIL_PER_VOLT, temps / 4.0 - 40.0)
    return fixed / 65536.0 - law, law


def draw_windows(truth, rng, count, num_events):
    """Random constant-level windows: counts, level, volts, temperature."""
    levels = rng.integers(0, em.NUM_LEVELS, count)
    clocks = np.array(truth.params["level_clocks_per_cycle"])[levels]
    volts = np.array(truth.params["level_volts"])[levels]
    celsius = rng.uniform(25.0, 105.0, count)

    # Mix sparse and dense events, with some windows nearly idle
    rates = rng.uniform(0.0, 1.0, (count, num_events))
    rates *= rng.uniform(0.1, 1.0, (count, 1))
    sparse = rng.random((count, num_events)) < 0.25
    rates = np.where(sparse, rates * 0.02, rates)
    trials = np.rint(clocks * em.WINDOW_CYCLES).astype(np.int64)
    counts = rng.binomial(trials[:, None], rates)
    counts = np.minimum(counts, em.WINDOW_CYCLES * em.ACT_MAX)
    return counts, levels, volts, celsius


def temp_code(celsius):
    """Sensor code of a temperature."""
    return np.clip(np.rint((celsius + 40.0) * 4), 0, 1023).astype(np.int64)


def characterize(build, truth_params, rng):
    """Fit one build's tables and return (bank, report dict)."""
    shape = em.BUILDS[build]
    num_events = shape["events"]
    truth = GroundTruth(truth_params, num_events)

    # Leakage grid and retention
    # Draw the region readings from a generator of their own, which keeps
    # the training and held-out draws of the main generator unchanged.
    region_rng = np.random.default_rng([truth_params["seed"], 1])
    grid = fit_leakage_grid(truth, rng, region_rng)
    ret_frac = int(round(truth_params["retention_fraction"] * 256))
    clocks = np.array(truth_params["level_clocks_per_cycle"])
    freq = np.rint(clocks * (1 << 12)).astype(np.int64)

    # Training set and least-squares fit of the dynamic term
    windows = truth_params["training_windows"]
    counts, _, volts, celsius = draw_windows(truth, rng, windows, num_events)

    # Subtract an idle reading at the same voltage and temperature, so that
    # the coarse grid's interpolation error does not bias the coefficients.
    leak_w = truth.leakage(volts, celsius)
    active = measure(truth, rng, truth.dynamic(counts, volts) + leak_w)
    idle = measure(truth, rng, leak_w)
    rail_codes = volts * em.VRAIL_PER_VOLT
    scale = (rail_codes / em.VREF) ** 2
    design = counts / em.WINDOW_CYCLES * scale[:, None]
    coef_w, _, rank, _ = np.linalg.lstsq(design, active - idle, rcond=None)
    if rank < num_events:
        raise RuntimeError("training set does not excite every event")
    coef = np.clip(np.rint(coef_w * (1 << 16)), 0, 0xFFFF).astype(np.int64)
    bank = em.Bank(coef=coef, level_freq=freq, leak_grid=grid, ret_frac=ret_frac)

    # Held-out windows through the bit-exact estimate against ground truth
    heldout = truth_params["heldout_windows"]
    counts, _, volts, celsius = draw_windows(truth, rng, heldout, num_events)
    true_w = truth.dynamic(counts, volts) + truth.leakage(volts, celsius)
    errors = []
    for index in range(heldout):
        vcode = int(round(volts[index] * em.VRAIL_PER_VOLT))
        window = em.Window(counts=counts[index:index + 1],
                           powered=np.array([256]),
                           vsum=np.array([vcode * 256]),
                           v2sum=np.array([vcode * vcode * 256]),
                           temp=temp_code(celsius[index:index + 1]))
        result = em.estimate_fixed(window, bank)
        errors.append(em.to_si(result["power"][0]) - true_w[index])
    errors = np.abs(np.array(errors))
    coef_error = np.abs(coef / 65536.0 - truth.coef_w).max()
    leak_error, leak_w = grid_error(truth, grid)
    report = {
        "leak_mean_w": float(leak_error.mean()),
        "leak_worst_w": float(np.abs(leak_error).max()),
        "leak_mean_rel": float(leak_error.sum() / leak_w.sum()),
        "leak_worst_rel": float(np.abs(leak_error / leak_w).max()),
        "heldout_max_w": float(errors.max()),
        "heldout_rms_w": float(np.sqrt((errors ** 2).mean())),
        "heldout_max_fs": float(errors.max() / 256.0),
        "coef_error_of_max": float(coef_error / truth.coef_w.max()),
    }
    return bank, report


def main():
    """Characterize both builds and check the fit against its bounds.

    Fits the event coefficients and leakage grid from a synthetic training
    set, quantizes them and writes char/tables_<build>.txt.
    """
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--truth", default=str(TRUTH_FILE))
    parser.add_argument("--out", help="output folder (default "
                        "$MSK_BUILD_DIR/char)")
    args = parser.parse_args()

    if args.out:
        out_dir = Path(args.out)
    elif os.environ.get("MSK_BUILD_DIR"):
        out_dir = Path(os.environ["MSK_BUILD_DIR"]) / "char"
    else:
        print("characterize: MSK_BUILD_DIR is not set and no --out given")
        return 1
    out_dir.mkdir(parents=True, exist_ok=True)

    with open(args.truth, encoding="ascii") as source:
        params = json.load(source)
    bounds = params["bounds"]
    failed = False
    for build in ("large", "small"):
        rng = np.random.default_rng(params["seed"])
        print(f"characterize: fitting the {build} build")
        bank, report = characterize(build, params, rng)
        path = out_dir / f"tables_{build}.txt"
        em.write_tables(path, bank)
        print(f"characterize: {build}: held-out max error "
              f"{report['heldout_max_w']:.4f} W "
              f"({100 * report['heldout_max_fs']:.4f} % of 256 W), "
              f"rms {report['heldout_rms_w']:.4f} W, coefficient error "
              f"{100 * report['coef_error_of_max']:.3f} % of the largest")
        print(f"characterize: {build}: leakage grid against the law over "
              f"the fit region: mean {1000 * report['leak_mean_w']:+.2f} mW "
              f"({100 * report['leak_mean_rel']:+.3f} % of leakage), worst "
              f"{1000 * report['leak_worst_w']:.2f} mW "
              f"({100 * report['leak_worst_rel']:.3f} %)")
        print(f"characterize: wrote {path}")
        if report["heldout_max_fs"] > bounds["heldout_error_fs"]:
            print(f"characterize: {build}: held-out error above "
                  f"{100 * bounds['heldout_error_fs']} % of full scale")
            failed = True
        if report["coef_error_of_max"] > bounds["coef_error_of_max"]:
            print(f"characterize: {build}: coefficient error above "
                  f"{100 * bounds['coef_error_of_max']} % of the largest")
            failed = True
    print("characterize: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
