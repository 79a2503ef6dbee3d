#!/usr/bin/env python3
"""Rail model test vectors"""

import json
import os
import sys
import zlib
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.model.msk_rail_model import (  # noqa: E402
    CORES_PER_RAIL, NUM_TERMS, STEP_CYCLES, VDIFF_MAX, VDIFF_MIN, VOLTAGE_MAX,
    Circuit, RailExact, coefficients, to_register)

BUILDS = {"large": {"cores": 64, "rails": 8}, "small": {"cores": 16, "rails": 2}}
NUM_LEVELS = 16
CURRENT_W = 27
VRAIL_W = 16
VDIFF_W = 17
COEF_W = 32
WINDOW_CYCLES = 256
RESET_CYCLES = 4

# Timing of the design, from the unit's chapter
VALID_DELAY = 11
OVERFLOW_DELAY = VALID_DELAY


def pack(values, width):
    """Hex string of the fields concatenated with index 0 lowest."""
    total = 0
    mask = (1 << width) - 1
    for index, value in enumerate(values):
        value = int(value)
        if value < -(1 << (width - 1)) or value > mask:
            raise ValueError(f"value {value} does not fit {width} bits")
        total |= (value & mask) << (index * width)
    return f"{total:0{(len(values) * width + 3) // 4}x}"


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class Cycle:
    """Inputs of one cycle."""

    rst_n: int
    window_done: int
    enable: int
    apply: int
    horizon: int
    current: list
    vforce: list
    coef: list
    ceiling: list
    vmin: list


@dataclass
class Stimulus:
    """Per-cycle inputs of one case, built step by step."""

    cores: int
    rails: int
    rng: np.random.Generator
    rows: list = field(default_factory=list)

    def __post_init__(self):
        self.rst_n = 0
        self.enable = 0
        self.horizon = 0
        self.current = [0] * self.rails
        self.vforce = [0] * self.rails
        self.coef = [[0] * NUM_TERMS for _ in range(self.rails)]
        self.ceiling = [0] * self.cores
        self.vmin = [0] * NUM_LEVELS
        self.slew = [0.0] * self.rails
        self.target = [0] * self.rails
        self.position = [0.0] * self.rails
        self.next_load = None
        self.origin = 0

    @property
    def cycle(self):
        return len(self.rows)

    @property
    def frame(self):
        """Frame counter in the next cycle."""
        return (self.cycle - self.origin) % STEP_CYCLES

    def reset(self, count=RESET_CYCLES):
        """Reset cycles with random inputs."""
        for _ in range(count):
            self.rst_n = 0
            self.run(1, apply=int(self.rng.integers(0, 2)),
                     enable=int(self.rng.integers(0, 2)))
            self.enable = 0
        self.rst_n = 1
        self.origin = self.cycle

    def set_vforce(self, rail, code):
        """Move the regulator output at once."""
        self.position[rail] = float(code)
        self.target[rail] = int(code)
        self.vforce[rail] = int(code)

    def slew_to(self, rail, code, rate):
        """Ramp the regulator output to code at rate codes per cycle."""
        self.target[rail] = int(code)
        self.slew[rail] = float(rate)

    def load_at_window(self, currents):
        """Currents committed at the next window done, in 2^-16 A."""
        self.next_load = [int(value) for value in currents]

    def run(self, count, apply=0, **fields):
        """Append cycles; fields change from the first of them on."""
        for name, value in fields.items():
            setattr(self, name, value)
        for index in range(count):
            window_done = 0
            if self.rst_n and self.cycle % WINDOW_CYCLES == 0:
                window_done = 1
                if self.next_load is not None:
                    self.current = list(self.next_load)
                    self.next_load = None

            # Regulator slew
            for rail in range(self.rails):
                error = self.target[rail] - self.position[rail]
                if error:
                    move = min(abs(error), self.slew[rail] or abs(error))
                    self.position[rail] += move if error > 0 else -move
                    self.vforce[rail] = int(np.floor(self.position[rail]))

            self.rows.append(Cycle(
                rst_n=self.rst_n, window_done=window_done,
                enable=self.enable, apply=apply if index == 0 else 0,
                horizon=self.horizon, current=list(self.current),
                vforce=list(self.vforce),
                coef=[list(row) for row in self.coef],
                ceiling=list(self.ceiling), vmin=list(self.vmin)))

    def until_window(self):
        """Run to the next window boundary."""
        remaining = (-self.cycle) % WINDOW_CYCLES
        self.run(remaining or WINDOW_CYCLES)


class RailUnit:
    """Cycle timing of the rail model around the bit-exact step.

    cycle() takes the inputs of one cycle and returns the outputs seen in
    that cycle, which come from earlier cycles only.
    """

    def __init__(self, cores, rails):
        self.cores = cores
        self.rails = rails
        self.steps = []
        self.reset()

    def reset(self):
        self.frame = 0
        self.pending = 0
        self.active = [[0] * NUM_TERMS for _ in range(self.rails)]
        self.models = [RailExact() for _ in range(self.rails)]
        self.voltage = [0] * self.rails
        self.droop = [0] * self.rails
        self.margin = [0] * self.rails
        self.due = []

    def vmin_code(self, row, rail):
        first = rail * CORES_PER_RAIL
        top = max(row.ceiling[first:first + CORES_PER_RAIL])
        return row.vmin[top]

    def cycle(self, index, row):
        """Return (valid, voltage, droop, margin, overflow, pending)."""
        valid = [0] * self.rails
        overflow = [0] * self.rails
        keep = []
        for when, kind, rail, outputs in self.due:
            if when != index:
                keep.append((when, kind, rail, outputs))
            elif kind == "valid":
                valid[rail] = 1
                self.voltage[rail] = outputs.voltage
                self.droop[rail] = outputs.droop
                self.margin[rail] = outputs.margin
            else:
                overflow[rail] = 1
        self.due = keep
        seen = (valid, list(self.voltage), list(self.droop),
                list(self.margin), overflow, self.pending)

        # Edge at the end of the cycle
        if not row.rst_n:
            self.reset()
            return seen
        rail = self.frame
        if rail < self.rails:
            model = self.models[rail]
            outputs = model.step(self.active[rail], row.current[rail],
                                 row.vforce[rail], row.enable, row.horizon,
                                 self.vmin_code(row, rail))
            self.due.append((index + VALID_DELAY, "valid", rail, outputs))
            if outputs.overflow:
                self.due.append((index + OVERFLOW_DELAY, "overflow", rail,
                                 outputs))
            self.steps.append({"cycle": index, "rail": rail,
                               "enable": row.enable, "v": model.v,
                               "i": model.i})

        # Copy after the step of rail 0, which still takes the old set
        if self.frame == 0 and self.pending:
            self.active = [list(values) for values in row.coef]
            self.pending = 0
        if row.apply:
            self.pending = 1
        self.frame = (self.frame + 1) % STEP_CYCLES
        return seen


def expected(stim):
    """Outputs of every cycle, the model's steps and what they reached."""
    unit = RailUnit(stim.cores, stim.rails)
    lines = []
    reset_seen = False
    reached = dict.fromkeys(("valid", "overflow", "pending", "enabled",
                             "voltage_low", "voltage_high", "droop_low",
                             "droop_high", "margin_low", "margin_high"), 0)
    for index, row in enumerate(stim.rows):
        valid, voltage, droop, margin, overflow, pending = unit.cycle(
            index, row)
        reached["overflow"] += sum(overflow)
        reached["pending"] += pending
        for rail in range(stim.rails):
            if not valid[rail]:
                continue
            reached["valid"] += 1
            reached["voltage_low"] += voltage[rail] == 0
            reached["voltage_high"] += voltage[rail] == VOLTAGE_MAX
            reached["droop_low"] += droop[rail] == VDIFF_MIN
            reached["droop_high"] += droop[rail] == VDIFF_MAX
            reached["margin_low"] += margin[rail] == VDIFF_MIN
            reached["margin_high"] += margin[rail] == VDIFF_MAX

        # Outputs are known from the first reset edge on
        lines.append(" ".join([
            "1" if reset_seen else "0", pack(valid, 1),
            pack(voltage, VRAIL_W), pack(droop, VDIFF_W),
            pack(margin, VDIFF_W), pack(overflow, 1), f"{pending:x}"]))
        reset_seen = reset_seen or not row.rst_n
    reached["enabled"] = sum(step["enable"] for step in unit.steps)
    return lines, unit.steps, reached


def write_case(stim, folder, meta):
    """Write stim, exp and meta.json of one case.

    stim lines: "c COEF", "g CEILING" and "m VMIN" change the shadow
    coefficients, the ceilings and the op_vmin table from the next cycle on;
    "s RST_N WINDOW_DONE ENABLE APPLY HORIZON CURRENT VFORCE" is one cycle.
    exp has one line per cycle: check valid voltage droop margin overflow
    apply_pending.
    """
    folder.mkdir(parents=True, exist_ok=True)
    previous = None
    with open(folder / "stim", "w", encoding="ascii") as out:
        for row in stim.rows:
            if previous is None or row.coef != previous.coef:
                flat = [to_register(value) for rail in row.coef
                        for value in rail]
                out.write(f"c {pack(flat, COEF_W)}\n")
            if previous is None or row.ceiling != previous.ceiling:
                out.write(f"g {pack(row.ceiling, 4)}\n")
            if previous is None or row.vmin != previous.vmin:
                out.write(f"m {pack(row.vmin, 8)}\n")
            out.write(" ".join([
                "s", f"{row.rst_n:x}", f"{row.window_done:x}",
                f"{row.enable:x}", f"{row.apply:x}", f"{row.horizon:02x}",
                pack(row.current, CURRENT_W), pack(row.vforce, VRAIL_W)])
                + "\n")
            previous = row
    lines, _, reached = expected(stim)
    with open(folder / "exp", "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")
    meta = dict(meta, cycles=len(stim.rows), rails=stim.rails,
                cores=stim.cores)
    (folder / "meta.json").write_text(json.dumps(meta, indent=1) + "\n")
    return reached


def read_stim(path, cores, rails):
    """Rebuild the per-cycle inputs from a stim file."""
    rows = []
    coef = [[0] * NUM_TERMS for _ in range(rails)]
    ceiling = [0] * cores
    vmin = [0] * NUM_LEVELS

    def fields(text, count, width):
        value = int(text, 16)
        return [(value >> (k * width)) & ((1 << width) - 1)
                for k in range(count)]

    for line in path.read_text().splitlines():
        words = line.split()
        if words[0] == "c":
            flat = [signed(v, COEF_W)
                    for v in fields(words[1], rails * NUM_TERMS, COEF_W)]
            coef = [flat[r * NUM_TERMS:(r + 1) * NUM_TERMS]
                    for r in range(rails)]
        elif words[0] == "g":
            ceiling = fields(words[1], cores, 4)
        elif words[0] == "m":
            vmin = fields(words[1], NUM_LEVELS, 8)
        elif words[0] == "s":
            rows.append(Cycle(
                rst_n=int(words[1], 16), window_done=int(words[2], 16),
                enable=int(words[3], 16), apply=int(words[4], 16),
                horizon=int(words[5], 16),
                current=fields(words[6], rails, CURRENT_W),
                vforce=fields(words[7], rails, VRAIL_W),
                coef=coef, ceiling=ceiling, vmin=vmin))
        else:
            raise ValueError(f"{path}: unknown line {line[:20]}")
    return rows


# Circuits

def amps(value):
    """Current in 2^-16 A."""
    return int(round(value * 65536))


def volts(value):
    """Voltage in rail codes."""
    return int(round(value / 25e-6))


def circuit_from(impedance, resonance, quality):
    """Series R, L and decap C from Z0 = sqrt(L/C), resonance and Q."""
    omega = 2 * np.pi * resonance
    return Circuit(impedance / quality, impedance / omega,
                   1 / (omega * impedance))


def damped_circuit(rng):
    """A rail with Q between 1 and 4 and resonance between 0.5 and 3 MHz."""
    return circuit_from(rng.uniform(1e-3, 3e-3), rng.uniform(0.5e6, 3e6),
                        rng.uniform(1.0, 4.0))


def resonant_circuit(rng):
    """A lightly damped rail (Q 10 to 20) near the window toggle rate."""
    toggle = 450e6 / (2 * WINDOW_CYCLES)
    return circuit_from(rng.uniform(1e-3, 3e-3),
                        toggle * rng.uniform(0.97, 1.03),
                        rng.uniform(10.0, 20.0))


def describe(circuit):
    return {"resistance": circuit.resistance,
            "inductance": circuit.inductance,
            "capacitance": circuit.capacitance}


def load_circuits(stim, circuits):
    """Shadow coefficients of every rail."""
    stim.coef = [coefficients(circuit) for circuit in circuits]


def start_rails(stim, circuits, setpoints):
    """Reset, load and apply the coefficients, run two disabled frames."""
    stim.reset()
    for rail, code in enumerate(setpoints):
        stim.set_vforce(rail, code)
    load_circuits(stim, circuits)
    stim.run(3)
    stim.run(1, apply=1)
    stim.run(2 * STEP_CYCLES + 5)


def scipy_meta(stim, circuits, start):
    """Mark every rail for the SciPy comparison from cycle start on."""
    return {"scipy": [{"rail": rail, "from_cycle": start,
                       "circuit": describe(circuit)}
                      for rail, circuit in enumerate(circuits)]}


# Cases

def case_step(stim):
    """Load steps up and down on damped rails at fixed set points."""
    rng = stim.rng
    circuits = [damped_circuit(rng) for _ in range(stim.rails)]
    setpoints = [volts(rng.uniform(0.75, 1.0)) for _ in range(stim.rails)]
    start_rails(stim, circuits, setpoints)
    start = stim.cycle
    stim.run(1, enable=1)
    stim.until_window()
    for _ in range(3):
        stim.load_at_window([amps(rng.uniform(10, 60))
                             for _ in range(stim.rails)])
        stim.until_window()
        stim.until_window()
        stim.load_at_window([amps(rng.uniform(0, 15))
                             for _ in range(stim.rails)])
        stim.until_window()
        stim.until_window()
    return scipy_meta(stim, circuits, start)


def case_ramp(stim):
    """Regulator slews up and down under load."""
    rng = stim.rng
    circuits = [damped_circuit(rng) for _ in range(stim.rails)]
    setpoints = [volts(0.7) + rail * 40 for rail in range(stim.rails)]
    start_rails(stim, circuits, setpoints)
    start = stim.cycle
    stim.run(1, enable=1)
    stim.load_at_window([amps(rng.uniform(5, 30))
                         for _ in range(stim.rails)])
    stim.until_window()
    for rate in (0.3, 2.5, 10.0, 40.0):
        for rail in range(stim.rails):
            stim.slew_to(rail, volts(rng.uniform(0.9, 1.05)),
                         rate * rng.uniform(0.8, 1.2))
        stim.run(int(rng.integers(600, 900)))
        for rail in range(stim.rails):
            stim.slew_to(rail, volts(rng.uniform(0.65, 0.8)),
                         rate * rng.uniform(0.8, 1.2))
        stim.load_at_window([amps(rng.uniform(5, 40))
                             for _ in range(stim.rails)])
        stim.run(int(rng.integers(600, 900)))
    stim.until_window()
    return scipy_meta(stim, circuits, start)


def case_resonance(stim):
    """Load toggled every window on lightly damped rails."""
    rng = stim.rng
    circuits = [resonant_circuit(rng) for _ in range(stim.rails)]
    setpoints = [volts(rng.uniform(0.85, 0.95)) for _ in range(stim.rails)]
    start_rails(stim, circuits, setpoints)
    start = stim.cycle
    stim.run(1, enable=1)
    stim.until_window()

    # Size the toggle for a swing of about 150 mV at resonance
    swing = []
    for circuit in circuits:
        impedance = np.sqrt(circuit.inductance / circuit.capacitance)
        swing.append(0.15 / (2 / np.pi * circuit.quality * impedance))
    base = [rng.uniform(2, 10) for _ in range(stim.rails)]
    for window in range(60):
        high = window % 2 == 0
        stim.load_at_window([amps(base[r] + (swing[r] if high else 0))
                             for r in range(stim.rails)])
        stim.until_window()
    stim.load_at_window([amps(value) for value in base])
    stim.until_window()
    stim.until_window()
    meta = scipy_meta(stim, circuits, start)
    meta["quality"] = [circuit.quality for circuit in circuits]
    return meta


def case_apply(stim):
    """Coefficient sets written and applied at every frame phase."""
    rng = stim.rng
    first = [damped_circuit(rng) for _ in range(stim.rails)]
    setpoints = [volts(rng.uniform(0.75, 1.0)) for _ in range(stim.rails)]
    start_rails(stim, first, setpoints)
    stim.run(1, enable=1)
    stim.load_at_window([amps(rng.uniform(10, 50))
                         for _ in range(stim.rails)])
    stim.until_window()
    stim.run(300)

    # Shadow writes without an apply change nothing
    for _ in range(5):
        stim.coef = [[int(v) for v in rng.integers(-2**31, 2**31, NUM_TERMS)]
                     for _ in range(stim.rails)]
        stim.run(int(rng.integers(5, 40)))
    load_circuits(stim, first)
    stim.run(20)

    # Apply at every phase of the frame counter, pulses while pending
    for phase in range(STEP_CYCLES):
        circuits = [damped_circuit(rng) for _ in range(stim.rails)]
        load_circuits(stim, circuits)
        stim.run((phase - stim.frame) % STEP_CYCLES + STEP_CYCLES)
        stim.run(1, apply=1)
        if phase % 3 == 1:
            stim.run(2)
            stim.run(1, apply=1)
        stim.run(int(rng.integers(150, 400)))
        if phase % 2:
            stim.load_at_window([amps(rng.uniform(5, 50))
                                 for _ in range(stim.rails)])

    # Shadow changes between the apply and the frame boundary
    for _ in range(4):
        stim.run((1 - stim.frame) % STEP_CYCLES + STEP_CYCLES)
        stim.run(1, apply=1)
        stim.run(2)
        load_circuits(stim, [damped_circuit(rng) for _ in range(stim.rails)])
        stim.run(200)

    # An apply in the copy cycle itself leaves a second copy pending
    for _ in range(3):
        load_circuits(stim, [damped_circuit(rng) for _ in range(stim.rails)])
        stim.run((5 - stim.frame) % STEP_CYCLES + STEP_CYCLES)
        stim.run(1, apply=1)
        stim.run((0 - stim.frame) % STEP_CYCLES)
        stim.run(1, apply=1)
        load_circuits(stim, [damped_circuit(rng) for _ in range(stim.rails)])
        stim.run(200)

    # A reset clears the active set
    stim.reset(2)
    stim.run(100, enable=1)
    stim.run(1, apply=1)
    stim.run(300)
    return {}


def case_enable(stim):
    """Enable off and on at random phases with ramps and load steps."""
    rng = stim.rng
    circuits = [damped_circuit(rng) for _ in range(stim.rails)]
    setpoints = [volts(rng.uniform(0.75, 1.0)) for _ in range(stim.rails)]

    # Enabled from reset, before any apply
    stim.reset()
    for rail, code in enumerate(setpoints):
        stim.set_vforce(rail, code)
    load_circuits(stim, circuits)
    stim.run(30, enable=1)
    stim.run(1, apply=1)
    stim.run(100)
    for _ in range(12):
        stim.run(int(rng.integers(20, 200)), enable=0)
        for rail in range(stim.rails):
            stim.slew_to(rail, volts(rng.uniform(0.7, 1.0)),
                         rng.uniform(0.5, 20))
        stim.run(int(rng.integers(1, 12)))
        stim.run(int(rng.integers(100, 400)), enable=1)
        stim.load_at_window([amps(rng.uniform(0, 50))
                             for _ in range(stim.rails)])
    stim.run(3, enable=0)
    stim.run(3, enable=1)
    stim.run(200)
    return {}


def case_overflow(stim):
    """Unstable and oversized coefficients drive v and i into saturation."""
    rng = stim.rng
    stim.reset()
    for rail in range(stim.rails):
        stim.set_vforce(rail, volts(0.9))
    stim.ceiling = [int(v) for v in rng.integers(0, 16, stim.cores)]
    stim.vmin = [int(v) for v in rng.integers(100, 220, NUM_LEVELS)]
    one = 1 << 20
    sets = [
        # v grows by 1.5 per step
        [int(1.5 * one), 0, 0, 0, 0, 0, one // 4, 0, 0, 0],
        # v alternates in sign and grows
        [int(-1.75 * one), 0, 0, 0, 0, 0, one, 0, 0, 0],
        # i grows, v follows it
        [one // 2, one, 0, int(1.9 * one), 0, one, 0, one, 0, 0],
        # one step saturates both from the load
        [0, 0, 0, 0, -2000 * one, 2000 * one, 0, 0, 0, 0],
        # largest coefficients on every term
        [2**31 - 1] * 4 + [-2**31] * 6,
    ]
    stim.run(1, enable=1)
    for values in sets:
        stim.coef = [list(values) for _ in range(stim.rails)]
        stim.run(3, horizon=int(rng.integers(0, 256)))
        stim.run(1, apply=1)
        stim.run(8 * 60)
        stim.load_at_window([amps(rng.uniform(500, 2047))
                             for _ in range(stim.rails)])
        stim.until_window()

        # Recover through the disabled state
        stim.run(40, enable=0)
        stim.run(1, enable=1)
    return {}


def case_horizon(stim):
    """Horizon, ceilings and op_vmin changing under a resonant rail."""
    rng = stim.rng
    circuits = [resonant_circuit(rng) for _ in range(stim.rails)]
    setpoints = [volts(rng.uniform(0.8, 0.95)) for _ in range(stim.rails)]
    stim.vmin = [int(v) for v in np.sort(rng.integers(120, 220, NUM_LEVELS))]
    start_rails(stim, circuits, setpoints)
    stim.run(1, enable=1)
    for window in range(24):
        stim.load_at_window([amps(rng.uniform(2, 30))
                             for _ in range(stim.rails)])
        for _ in range(8):
            stim.horizon = int(rng.choice([0, 1, 2, 7, 31, 128, 255,
                                           int(rng.integers(0, 256))]))
            stim.ceiling = [int(v) for v in rng.integers(0, 16, stim.cores)]
            if rng.random() < 0.3:
                stim.vmin = [int(v) for v in rng.integers(0, 256, NUM_LEVELS)]
            if rng.random() < 0.3:
                for rail in range(stim.rails):
                    stim.slew_to(rail, volts(rng.uniform(0.7, 1.0)),
                                 rng.uniform(1, 80))
            stim.run(int(rng.integers(1, 64)))
        stim.until_window()
    return {}


CASES = {
    "step": case_step,
    "ramp": case_ramp,
    "resonance": case_resonance,
    "apply": case_apply,
    "enable": case_enable,
    "overflow": case_overflow,
    "horizon": case_horizon,
}


# Outputs each case must reach, so that its test means something
GOALS = {
    "overflow": ("overflow", "voltage_low", "voltage_high"),
    "horizon": ("droop_low", "droop_high", "margin_low", "margin_high"),
    "apply": ("pending", "voltage_low"),
}


def check_stimulus(case, stim):
    """Loads change only with a window-done strobe; return the count of faults."""
    faults = 0
    for index in range(1, len(stim.rows)):
        row, before = stim.rows[index], stim.rows[index - 1]
        if row.current != before.current and not row.window_done:
            faults += 1
            print(f"gen_rail_vectors: {case}: load changes without "
                  f"window_done in cycle {index}")
    return faults


def main():
    build_dir = Path(os.environ.get("MSK_BUILD_DIR", "build/test"))
    faults = 0
    for build, sizes in BUILDS.items():
        for name, make in CASES.items():
            case = f"{name}_{build}"
            seed = zlib.crc32(case.encode())
            stim = Stimulus(sizes["cores"], sizes["rails"],
                            np.random.default_rng(seed))
            meta = make(stim)
            meta["case"] = case
            reached = write_case(stim, build_dir / "rail" / case, meta)
            faults += check_stimulus(case, stim)
            summary = ", ".join(f"{key} {value}"
                                for key, value in reached.items())
            print(f"gen_rail_vectors: {case}: {len(stim.rows)} cycles, "
                  f"{summary}")
            missed = [goal for goal in GOALS.get(name, ()) + ("valid",
                                                              "enabled")
                      if not reached[goal]]
            if missed:
                faults += 1
                print(f"gen_rail_vectors: {case} never reaches "
                      f"{', '.join(missed)}")
    print("TEST PASSED" if not faults else "TEST FAILED")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
