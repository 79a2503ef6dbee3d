#!/usr/bin/env python3
"""Rail circuit of the top-level testbench and its rail model coefficients."""

import sys

import numpy as np

# Testbench rail circuit, the same on every rail
RAIL_R_OHM = 0.6e-3
RAIL_L_HENRY = 100e-12
RAIL_C_FARAD = 10e-6

CLOCK_HZ = 450e6
STEP_CYCLES = 8
COEF_FRAC = 20
VOLT_UNIT = 25e-6 / 4096
AMP_UNIT = 2.0 ** -20
TERMS = ("A11", "A12", "A21", "A22", "B1", "B2", "C1", "C2", "D1", "D2")


def expm(matrix):
    """Return exp(matrix) by scaling, a Taylor series and squaring."""
    norm = np.linalg.norm(matrix, 1)
    squarings = max(0, int(np.ceil(np.log2(norm))) + 4) if norm > 0 else 0
    scaled = matrix / 2.0 ** squarings
    result = np.eye(len(matrix))
    term = np.eye(len(matrix))
    for order in range(1, 30):
        term = term @ scaled / order
        result = result + term
    for _ in range(squarings):
        result = result @ result
    return result


def discretize(resistance, inductance, capacitance, seconds):
    """Return Phi, G bI, G bV and F bV of one step of the given length.

    The load is held over the step and the set point ramps linearly, so one
    exponential of the block matrix gives every term.
    """
    circuit = np.array([[0.0, 1.0 / capacitance],
                        [-1.0 / inductance, -resistance / inductance]])
    load_input = np.array([-1.0 / capacitance, 0.0])
    set_input = np.array([0.0, 1.0 / inductance])
    block = np.zeros((5, 5))
    block[0:2, 0:2] = circuit * seconds
    block[0:2, 2] = load_input * seconds
    block[0:2, 3] = set_input * seconds
    block[3, 4] = 1.0
    exponential = expm(block)
    return (exponential[0:2, 0:2], exponential[0:2, 2], exponential[0:2, 3],
            exponential[0:2, 4])


def coefficient_values(resistance=RAIL_R_OHM, inductance=RAIL_L_HENRY,
                       capacitance=RAIL_C_FARAD):
    """Return the ten coefficients in state units, in register order."""
    step = STEP_CYCLES / CLOCK_HZ
    phi, load, setpoint, slope = discretize(resistance, inductance,
                                            capacitance, step)
    ratio = AMP_UNIT / VOLT_UNIT
    return [phi[0, 0], phi[0, 1] * ratio, phi[1, 0] / ratio, phi[1, 1],
            load[0] * ratio, load[1], setpoint[0], setpoint[1] / ratio,
            slope[0], slope[1] / ratio]


def coefficient_registers(values):
    """Round each coefficient to its Q11.20 register value."""
    registers = []
    for name, value in zip(TERMS, values):
        code = int(round(value * 2 ** COEF_FRAC))
        if not -2 ** 31 <= code < 2 ** 31:
            raise ValueError(f"coefficient {name} = {value} does not fit Q11.20")
        registers.append(code)
    return registers


def plant_lines():
    """Return the text lines that describe the rail circuit to the testbench."""
    lines = [f"rlc {RAIL_R_OHM:.9e} {RAIL_L_HENRY:.9e} {RAIL_C_FARAD:.9e}"]

    # One clock cycle with both inputs held, for the testbench plant
    phi, load, setpoint, _ = discretize(RAIL_R_OHM, RAIL_L_HENRY, RAIL_C_FARAD,
                                        1.0 / CLOCK_HZ)
    lines.append("cycle " + " ".join(f"{x:.17e}" for x in (
        phi[0, 0], phi[0, 1], phi[1, 0], phi[1, 1], load[0], load[1],
        setpoint[0], setpoint[1])))

    # One model step in volts and amperes, for the testbench prediction
    phi, load, setpoint, slope = discretize(
        RAIL_R_OHM, RAIL_L_HENRY, RAIL_C_FARAD, STEP_CYCLES / CLOCK_HZ)
    lines.append("step " + " ".join(f"{x:.17e}" for x in (
        phi[0, 0], phi[0, 1], phi[1, 0], phi[1, 1], load[0], load[1],
        setpoint[0], setpoint[1], slope[0], slope[1])))

    # Register values of the rail model
    registers = coefficient_registers(coefficient_values())
    for index, code in enumerate(registers):
        lines.append(f"coef {index} {code & 0xFFFFFFFF:08x}")
    return lines


def main():
    """Print the coefficient registers of the testbench rail circuit."""
    values = coefficient_values()
    registers = coefficient_registers(values)
    print(f"rail circuit: R {RAIL_R_OHM * 1e3:.3f} mOhm, "
          f"L {RAIL_L_HENRY * 1e12:.1f} pH, C {RAIL_C_FARAD * 1e6:.2f} uF")
    for name, value, code in zip(TERMS, values, registers):
        print(f"{name:4s} {value:+.9f} 0x{code & 0xFFFFFFFF:08x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
