#!/usr/bin/env python3
"""Rail model checks"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model.msk_rail_model import (  # noqa: E402
    RAIL_CODE_VOLTS, STATE_MAX, STATE_MIN, Circuit, RailExact, RailFloat,
    coefficients, discretize, quantize, simulate, state_coefficients)

failures = []
ONE = 1 << 20


def check(name, condition, detail=""):
    """Record and print one check."""
    print(f"test_rail_model: {name}: {'ok' if condition else 'FAILED'} "
          f"{detail}")
    if not condition:
        failures.append(name)


def coef(**terms):
    """Coefficient list from named terms in units of one."""
    names = ("A11", "A12", "A21", "A22", "B1", "B2", "C1", "C2", "D1", "D2")
    return [int(terms.get(name, 0) * ONE) for name in names]


def test_discretization():
    """Float64 steps match the integrated circuit over a ramp and a step."""
    circuit = Circuit(0.4e-3, 0.5e-9, 60e-6)
    rng = np.random.default_rng(3)
    count = 300
    loads = np.repeat(rng.uniform(0, 60, count // 30 + 1), 30)[:count + 1]
    setpoints = 0.8 + 0.1 * np.clip(np.arange(count + 1) - 100, 0, 50) / 50
    v_sim, i_sim = simulate(circuit, 0.8, 0.0, loads, setpoints)
    phi, load, setpoint, slope = discretize(circuit)
    state = np.array([0.8, 0.0])
    worst_v = worst_i = 0.0
    for k in range(1, count + 1):
        state = (phi @ state + load * loads[k - 1]
                 + setpoint * setpoints[k - 1]
                 + slope * (setpoints[k] - setpoints[k - 1]))
        worst_v = max(worst_v, abs(state[0] - v_sim[k - 1]))
        worst_i = max(worst_i, abs(state[1] - i_sim[k - 1]))
    check("exact step against SciPy", worst_v < 1e-9 and worst_i < 1e-6,
          f"(worst {worst_v * 1e3:.2e} mV, {worst_i:.2e} A)")

    # Steady state of a held input is v = V - R I, i = I
    eye = np.eye(2)
    steady = np.linalg.solve(eye - phi, load * 40 + setpoint * 0.9)
    check("steady state", abs(steady[0] - (0.9 - 0.4e-3 * 40)) < 1e-12
          and abs(steady[1] - 40) < 1e-9, f"({steady})")


def test_coefficients():
    """Signs, scaling and range of the register values."""
    circuit = Circuit(1e-3, 0.3e-9, 80e-6)
    values = state_coefficients(circuit)
    codes = coefficients(circuit)
    check("load term of v is negative", codes[4] < 0)
    check("rounded to Q11.20",
          all(abs(c - v * ONE) <= 0.5 for c, v in zip(codes, values)))
    rejected = False
    try:
        quantize([2048.0] + [0.0] * 9)
    except ValueError:
        rejected = True
    check("out of range refused", rejected)
    check("2047.999999 accepted",
          quantize([2048.0 - 2.0 ** -20] + [0.0] * 9)[0] == 2**31 - 1)


def test_update_arithmetic():
    """Exact products, one floor, saturation without wrap."""
    rail = RailExact()
    rail.v, rail.i = 3, -5
    rail.load, rail.setpoint = 7, 11

    # 0.5 * 3 + 0.25 * -5 = 0.25 floors to 0; a single floor, not two
    v, i, over = rail.update(coef(A11=0.5, A12=0.25, A21=-0.5), 7, 11, True)
    check("single floor", v == 0 and i == -2 and not over, f"({v}, {i})")

    # Load and set point terms in state units
    v, i, over = rail.update(coef(B1=1, B2=-1, C1=1, C2=1, D1=1, D2=2),
                             7, 20, True)
    check("input scaling", v == (7 << 4) + (11 << 12) + (9 << 12)
          and i == -(7 << 4) + (11 << 12) + (18 << 12), f"({v}, {i})")

    rail.v = STATE_MAX
    v, _, over = rail.update(coef(A11=1.5), 0, 0, True)
    check("positive saturation", v == STATE_MAX and over)
    rail.v = STATE_MIN
    v, _, over = rail.update(coef(A11=1.5), 0, 0, True)
    check("negative saturation", v == STATE_MIN and over)
    rail.v, rail.i = 0, STATE_MIN
    _, i, over = rail.update(coef(A22=-1), 0, 0, True)
    check("current saturation", i == STATE_MAX and over)

    # 2^31 - 1 exactly is no clamp
    rail.v, rail.i = STATE_MAX, 0
    v, _, over = rail.update(coef(A11=1), 0, 0, True)
    check("largest value passes", v == STATE_MAX and not over)


def test_outputs():
    """Voltage, droop and margin, clamps and the disabled state."""
    rail = RailExact()
    out = rail.step(coef(), 0, 36000, False, 0, 0)
    check("disabled step", rail.v == 36000 << 12 and rail.i == 0
          and out.voltage == 36000, f"({out})")

    # Slope from the previous state, extrapolated over 3 steps
    out = rail.step(coef(A11=1, C1=0), 0, 36000, True, 3, 150)
    check("flat after disabled step", out.droop == 0
          and out.margin == 36000 - 200 * 150, f"({out})")
    rail.v = 36000 << 12
    out = rail.step(coef(A11=1, A12=0), 0, 36000, True, 0, 0)
    previous = rail.v
    out = rail.step(coef(A11=1, C1=-2.0 ** -12 * 10), 0, 36000, True, 4, 100)
    slope = rail.v - previous
    v_ext = rail.v + 4 * slope
    check("extrapolated droop", out.droop == ((36000 << 12) - v_ext) >> 12,
          f"({out.droop}, slope {slope})")
    check("extrapolated margin", out.margin == (v_ext >> 12) - 20000,
          f"({out.margin})")

    rail.v = -(5 << 12)
    out = rail.step(coef(A11=1), 0, 0, True, 0, 0)
    check("negative voltage reads 0", out.voltage == 0 and out.margin == -5)
    rail.v = STATE_MAX
    out = rail.step(coef(A11=1), 0, 0, True, 255, 0)
    check("high voltage reads 65535", out.voltage == 65535
          and out.margin == 65535 and out.droop == -65536, f"({out})")
    rail.v = STATE_MIN
    out = rail.step(coef(A11=1), 0, 65535, True, 255, 255)
    check("droop and margin clamp", out.droop == 65535
          and out.margin == -65536, f"({out})")


def test_first_enabled_step():
    """The first enabled step uses the samples of the step before it."""
    rail = RailExact()
    rail.step(coef(), 100, 30000, False, 0, 0)
    rail.step(coef(B1=1, C1=1, D1=1), 200, 30100, True, 0, 0)
    check("previous samples", rail.v == (100 << 4) + (30000 << 12)
          + (100 << 12), f"({rail.v})")


def test_exact_against_float():
    """Rounding keeps the bit-exact voltage near the float64 update."""
    circuit = Circuit(0.2e-3, 0.33e-9, 100e-6)
    codes = coefficients(circuit)
    rng = np.random.default_rng(7)
    exact = RailExact()
    exact.step(codes, 0, 36000, False, 0, 0)
    floating = RailFloat(np.array(codes, dtype=float) / ONE)
    floating.start(exact.v, 0, 0, 36000)
    worst = 0.0
    load = 0
    for k in range(2000):
        if k % 32 == 0:
            load = int(rng.integers(0, 40 << 16))
        setpoint = 36000 + int(400 * np.sin(k / 50))
        exact.step(codes, load, setpoint, True, 0, 0)
        volts = floating.step(load, setpoint)
        worst = max(worst, abs(exact.v / 4096 - volts))
    check("bit-exact near float64", worst * RAIL_CODE_VOLTS * 1e3 < 0.01,
          f"(worst {worst * RAIL_CODE_VOLTS * 1e3:.2e} mV)")


def main():
    test_discretization()
    test_coefficients()
    test_update_arithmetic()
    test_outputs()
    test_first_enabled_step()
    test_exact_against_float()
    print(f"test_rail_model: {len(failures)} failures")
    print("TEST PASSED" if not failures else "TEST FAILED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
