"""Rail model reference"""

from dataclasses import dataclass

import numpy as np
from scipy.integrate import solve_ivp
from scipy.linalg import expm

# Step and units
CLOCK_HZ = 450e6
STEP_CYCLES = 8
STEP_SECONDS = STEP_CYCLES / CLOCK_HZ
RAIL_CODE_VOLTS = 25e-6
V_GUARD = 12
V_LSB = RAIL_CODE_VOLTS / (1 << V_GUARD)
LOAD_FRAC = 16
I_FRAC = 20
I_LSB = 2.0 ** -I_FRAC
LOAD_SHIFT = I_FRAC - LOAD_FRAC

# Formats
COEF_W = 32
COEF_FRAC = 20
STATE_W = 32
STATE_MIN = -(1 << (STATE_W - 1))
STATE_MAX = (1 << (STATE_W - 1)) - 1
COEF_MIN = -(1 << (COEF_W - 1))
COEF_MAX = (1 << (COEF_W - 1)) - 1
VOLTAGE_MAX = (1 << 16) - 1
VDIFF_MIN = -(1 << 16)
VDIFF_MAX = (1 << 16) - 1
HORIZON_MAX = 255
RAIL_PER_VCODE = 200
CORES_PER_RAIL = 8
TERMS = ("A11", "A12", "A21", "A22", "B1", "B2", "C1", "C2", "D1", "D2")
NUM_TERMS = len(TERMS)


def clamp(value, low, high):
    """Return value limited to [low, high]."""
    return max(low, min(high, value))


@dataclass(frozen=True)
class Circuit:
    """Series R and L from the regulator into decoupling C, in SI units."""

    resistance: float
    inductance: float
    capacitance: float

    @property
    def resonance_hz(self):
        return 1.0 / (2.0 * np.pi * np.sqrt(self.inductance * self.capacitance))

    @property
    def quality(self):
        return np.sqrt(self.inductance / self.capacitance) / self.resistance

    def matrices(self):
        """State matrix and input columns of (v, i) for the load and set point."""
        r, l, c = self.resistance, self.inductance, self.capacitance
        a = np.array([[0.0, 1.0 / c], [-1.0 / l, -r / l]])
        b_load = np.array([-1.0 / c, 0.0])
        b_set = np.array([0.0, 1.0 / l])
        return a, b_load, b_set


def discretize(circuit, step=STEP_SECONDS):
    """Exact step of the circuit in SI units.

    Returns (phi, load, setpoint, slope): the transition matrix, the
    zero-order-hold columns of the load and set point, and the column of
    the set point's change over the step, which enters linearly in time.
    """
    a, b_load, b_set = circuit.matrices()

    # Augment with the load, the set point and its change per step
    f = np.zeros((5, 5))
    f[:2, :2] = a
    f[:2, 2] = b_load
    f[:2, 3] = b_set
    f[3, 4] = 1.0 / step
    m = expm(f * step)
    return m[:2, :2], m[:2, 2], m[:2, 3], m[:2, 4]


def state_coefficients(circuit, step=STEP_SECONDS):
    """The ten coefficients as real numbers in state units, register order."""
    phi, load, setpoint, slope = discretize(circuit, step)
    to_v = I_LSB / V_LSB
    to_i = V_LSB / I_LSB
    return np.array([
        phi[0, 0], phi[0, 1] * to_v, phi[1, 0] * to_i, phi[1, 1],
        load[0] * to_v, load[1],
        setpoint[0], setpoint[1] * to_i,
        slope[0], slope[1] * to_i,
    ])


def quantize(values):
    """Round real coefficients to Q11.20 register values."""
    codes = [int(np.rint(value * (1 << COEF_FRAC))) for value in values]
    for term, code in zip(TERMS, codes):
        if not COEF_MIN <= code <= COEF_MAX:
            raise ValueError(f"{term} = {code / (1 << COEF_FRAC)} does not "
                             f"fit Q11.{COEF_FRAC}")
    return codes


def coefficients(circuit, step=STEP_SECONDS):
    """Register values of one rail."""
    return quantize(state_coefficients(circuit, step))


def to_register(code):
    """Two's complement 32-bit register image of a coefficient."""
    return code & ((1 << COEF_W) - 1)


@dataclass
class RailOutputs:
    """Outputs of one rail after a step."""

    voltage: int = 0
    droop: int = 0
    margin: int = 0
    overflow: bool = False


def saturate(value):
    """Return (sat32(value), clamped)."""
    limited = clamp(value, STATE_MIN, STATE_MAX)
    return limited, limited != value


class RailExact:
    """Bit-exact state and outputs of one rail.

    Every quantity is a Python integer: state v in 2^-12 rail codes, state
    i in 2^-20 A, load in 2^-16 A, set point in rail codes, coefficients as
    signed Q11.20 register values.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.v = 0
        self.i = 0
        self.load = 0
        self.setpoint = 0
        self.outputs = RailOutputs()

    def update(self, coef, load, setpoint, enable):
        """Return (v, i, overflow) of the next step, state left unchanged."""
        if not enable:
            return setpoint << V_GUARD, 0, False
        a11, a12, a21, a22, b1, b2, c1, c2, d1, d2 = coef
        u_load = self.load << LOAD_SHIFT
        u_set = self.setpoint << V_GUARD
        u_slope = (setpoint - self.setpoint) << V_GUARD

        # Sum the exact products, one floor
        sum_v = (a11 * self.v + a12 * self.i + b1 * u_load + c1 * u_set
                 + d1 * u_slope)
        sum_i = (a21 * self.v + a22 * self.i + b2 * u_load + c2 * u_set
                 + d2 * u_slope)
        v, v_clamped = saturate(sum_v >> COEF_FRAC)
        i, i_clamped = saturate(sum_i >> COEF_FRAC)
        return v, i, v_clamped or i_clamped

    def step(self, coef, load, setpoint, enable, horizon, vmin_code):
        """Advance one step with this step's samples and return the outputs.

        vmin_code:  op_vmin of the highest ceiling on the rail, in 5 mV codes
        """
        previous = self.v
        v, i, overflow = self.update(coef, load, setpoint, enable)
        self.v, self.i = v, i
        self.load, self.setpoint = load, setpoint

        # Extrapolate over the horizon
        v_ext = v + horizon * (v - previous)
        self.outputs = RailOutputs(
            voltage=clamp(v >> V_GUARD, 0, VOLTAGE_MAX),
            droop=clamp(((setpoint << V_GUARD) - v_ext) >> V_GUARD,
                        VDIFF_MIN, VDIFF_MAX),
            margin=clamp((v_ext >> V_GUARD) - RAIL_PER_VCODE * vmin_code,
                         VDIFF_MIN, VDIFF_MAX),
            overflow=overflow)
        return self.outputs


class RailFloat:
    """The same update in float64, in state units, without rounding."""

    def __init__(self, coef):
        self.coef = np.asarray(coef, dtype=float)
        self.v = 0.0
        self.i = 0.0
        self.load = 0.0
        self.setpoint = 0.0

    def start(self, v, i, load, setpoint):
        """Load the state and the samples of the step before."""
        self.v, self.i = float(v), float(i)
        self.load, self.setpoint = float(load), float(setpoint)

    def step(self, load, setpoint):
        """Advance one step and return the voltage in rail codes."""
        a11, a12, a21, a22, b1, b2, c1, c2, d1, d2 = self.coef
        u_load = self.load * (1 << LOAD_SHIFT)
        u_set = self.setpoint * (1 << V_GUARD)
        u_slope = (setpoint - self.setpoint) * (1 << V_GUARD)
        v = a11 * self.v + a12 * self.i + b1 * u_load + c1 * u_set + d1 * u_slope
        i = a21 * self.v + a22 * self.i + b2 * u_load + c2 * u_set + d2 * u_slope
        self.v, self.i = v, i
        self.load, self.setpoint = float(load), float(setpoint)
        return v / (1 << V_GUARD)


def simulate(circuit, v0, i0, loads, setpoints, step=STEP_SECONDS):
    """Continuous circuit by SciPy's integrator, in SI units.

    loads[k] and setpoints[k] are the samples of step k (amps and volts),
    k = 0..n, with the state (v0, i0) at step 0. Over step k the load is
    loads[k - 1] and the set point runs linearly from setpoints[k - 1] to
    setpoints[k]. Returns v and i at steps 1..n.
    """
    loads = np.asarray(loads, dtype=float)
    setpoints = np.asarray(setpoints, dtype=float)
    count = len(loads) - 1
    times = np.arange(count + 1) * step
    r, l, c = circuit.resistance, circuit.inductance, circuit.capacitance
    v_out = np.empty(count)
    i_out = np.empty(count)
    state = np.array([float(v0), float(i0)])

    # Integrate each run of steps with one load value
    first = 0
    while first < count:
        last = first + 1
        while last < count and loads[last] == loads[first]:
            last += 1
        load = loads[first]

        def slope(t, x, load=load):
            vset = np.interp(t, times, setpoints)
            return [(x[1] - load) / c, (vset - r * x[1] - x[0]) / l]

        # Stop at every step so the set point's corners are integrated exactly
        for k in range(first, last):
            result = solve_ivp(slope, (times[k], times[k + 1]), state,
                               method="DOP853", rtol=1e-12,
                               atol=[1e-12, 1e-9])
            if not result.success:
                raise RuntimeError(f"integration failed at step {k + 1}: "
                                   f"{result.message}")
            state = result.y[:, -1]
            v_out[k] = state[0]
            i_out[k] = state[1]
        first = last
    return v_out, i_out
