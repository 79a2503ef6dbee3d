#!/usr/bin/env python3
"""Estimator test vectors"""

import argparse
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))

from dv.model import msk_est_model as em  # noqa: E402

BANK_WORDS = 16 + 16 + 16 + em.LEAK_ENTRIES + 1
MAX_BANKS = 64
TAIL_CYCLES = 200
RESET_CYCLES = 4

FLAG_EXACT = 0x1
FLAG_FLOAT = 0x2
FLAG_TRUTH = 0x4
FLAG_ABORT = 0x8

LEVEL_CLOCKS = np.array([1.0, 1.5, 2.0, 2.75, 3.5, 4.25, 5.0, 6.0,
                         7.0, 8.0, 9.0, 10.0, 11.25, 12.5, 13.75, 15.0])
LEVEL_VFORCE = np.array([20000, 21200, 22400, 24000, 25600, 27200, 28800,
                         30400, 32000, 33600, 35200, 36800, 38800, 40800,
                         43200, 46000])


def pack(values, width):
    """Hex string of the fields concatenated with index 0 lowest."""
    total = 0
    for index, value in enumerate(np.asarray(values).reshape(-1)):
        value = int(value)
        if value < 0 or value >= 1 << width:
            raise ValueError(f"value {value} does not fit {width} bits")
        total |= value << (index * width)
    digits = (len(np.asarray(values).reshape(-1)) * width + 3) // 4
    return f"{total:0{digits}x}"


HEX_DIGITS = np.array(list("0123456789abcdef"))


def pack_nibbles(values):
    """Fast ``pack`` for 4-bit fields."""
    return "".join(HEX_DIGITS[np.asarray(values).reshape(-1)[::-1]])


def random_bank(rng, num_events):
    """A bank with random but valid contents."""
    coef = rng.integers(0, 1 << 16, num_events)
    if rng.random() < 0.5:
        coef = rng.integers(0, 4096, num_events)
    return em.Bank(coef=coef,
                   level_freq=rng.integers(0, 1 << 16, em.NUM_LEVELS),
                   leak_grid=rng.integers(0, 1 << 16, em.LEAK_ENTRIES),
                   ret_frac=int(rng.integers(0, 256)))


def nearest_level(clocks):
    """Level whose clock ratio is nearest."""
    clocks = np.asarray(clocks, dtype=np.float64)
    return np.abs(clocks[..., None] - LEVEL_CLOCKS).argmin(axis=-1)


class Builder:
    """Collects the cycles of one case and plans its windows."""

    def __init__(self, build, rng, char_bank):
        shape = em.BUILDS[build]
        self.cores = shape["cores"]
        self.rails = shape["rails"]
        self.events = shape["events"]
        self.rng = rng
        self.banks = [char_bank]
        self.window_banks = []
        self.chunks = []
        self.clock_phase = np.zeros(self.cores)
        self.flags = FLAG_EXACT | FLAG_FLOAT | FLAG_TRUTH
        self.held_gated = 0

    def bank_for_next_windows(self, bank_index, count=1):
        """Serve the next ``count`` windows to close from bank_index."""
        self.window_banks.extend([bank_index] * count)

    def _broadcast(self, value, count, tail, dtype):
        array = np.asarray(value, dtype=dtype)
        return np.broadcast_to(array, (count,) + tail).copy()

    def reset(self, count):
        """Append count cycles with rst_n low and random other inputs."""
        rng = self.rng
        self.chunks.append({
            "rst_n": np.zeros(count, dtype=np.int64),
            "powered": rng.integers(0, 2, (count, self.cores)),
            "clocked": rng.integers(0, 2, (count, self.cores)),
            "level": rng.integers(0, 16, (count, self.cores)),
            "vforce": rng.integers(0, 1 << 16, (count, self.rails)),
            "temp": rng.integers(0, 1024, (count, self.cores)),
            "act": rng.integers(0, 16, (count, self.cores, self.events)),
        })

    def cycles(self, count, clocks, prob, powered=1, level=None,
               vforce=None, temp=512, clocked=1):
        """Append count running cycles.

        clocks:   core clocks per PMU cycle, (C,) or (count, C)
        prob:     chance that an event fires on one core clock,
                  (C, E) or (count, C, E)
        powered:  1 while powered, scalar, (C,) or (count, C)
        level:    reported level, defaults to the nearest to clocks
        vforce:   rail voltage in force, (R,) or (count, R)
        temp:     filtered temperature, scalar, (C,) or (count, C)
        clocked:  1 while the core's clock runs, scalar, (C,) or (count, C)
        """
        cores, events = self.cores, self.events
        clocks = self._broadcast(clocks, count, (cores,), np.float64)
        prob = self._broadcast(prob, count, (cores, events), np.float64)
        powered = self._broadcast(powered, count, (cores,), np.int64)
        clocked = self._broadcast(clocked, count, (cores,), np.int64)
        if level is None:
            level = nearest_level(clocks)
        level = self._broadcast(level, count, (cores,), np.int64)
        if vforce is None:
            vforce = np.full(self.rails, 32000)
        vforce = self._broadcast(vforce, count, (self.rails,), np.int64)
        temp = self._broadcast(temp, count, (cores,), np.int64)

        # Whole core clocks in each PMU cycle, from a running phase
        edges = self.clock_phase + np.cumsum(clocks, axis=0)
        whole = np.floor(edges).astype(np.int64)
        start = np.floor(self.clock_phase).astype(np.int64)
        ticks = np.diff(np.vstack([start[None, :], whole]), axis=0)
        ticks = np.minimum(ticks, em.ACT_MAX)
        self.clock_phase = edges[-1] - np.floor(edges[-1])

        act = self.rng.binomial(ticks[:, :, None], np.clip(prob, 0, 1))
        act = act * (powered * clocked)[:, :, None]
        self.chunks.append({
            "rst_n": np.ones(count, dtype=np.int64),
            "powered": powered,
            "clocked": clocked,
            "level": level,
            "vforce": vforce,
            "temp": temp,
            "act": act.astype(np.int64),
        })

    def stitch(self):
        """Concatenate every chunk and add the tail."""
        clocks = np.full(self.cores, 4.0)
        self.cycles(TAIL_CYCLES, clocks,
                    np.full((self.cores, self.events), 0.3))
        return {key: np.concatenate([chunk[key] for chunk in self.chunks])
                for key in self.chunks[0]}

    def write(self, folder, flags_of_window=None):
        """Plan windows, compute expected results and write the files.

        folder/banks holds BANK_WORDS $readmemh words per bank, folder/stim
        one line per cycle (rst_n bank powered level vforce temp activity
        clocked)
        and folder/exp one line per window close.
        """
        data = self.stitch()
        total = len(data["rst_n"])

        # Window phase from reset
        closes = []
        counter = None
        for cycle in range(total):
            if not data["rst_n"][cycle]:
                counter = 0
                continue
            if counter is None:
                raise ValueError("a case must start in reset")
            if counter == em.WINDOW_CYCLES - 1:
                closes.append(cycle)
            counter = (counter + 1) % em.WINDOW_CYCLES

        # Bank in force, flipping only on closing edges
        plan = list(self.window_banks) or [0]
        plan += [plan[-1]] * max(0, len(closes) - len(plan))
        bank = np.full(total, plan[0], dtype=np.int64)
        for index, close in enumerate(closes):
            bank[close + 1:] = plan[index]
        if len(self.banks) > MAX_BANKS:
            raise ValueError("too many banks")

        folder.mkdir(parents=True, exist_ok=True)
        self._write_banks(folder / "banks")
        self._write_stim(folder / "stim", data, bank)
        windows = self._write_expected(folder / "exp", data, bank, closes,
                                       flags_of_window)
        return total, windows

    def _count_held_gated(self, data, span, freq, favg_window):
        """Count cores that held one level, powered, through a window with
        their clock stopped for part of it, and check that the window
        frequency is the level's."""
        level = data["level"][span]
        held = ((level == level[:1]).all(axis=0)
                & (data["powered"][span] == 1).all(axis=0)
                & (data["rst_n"][span] == 1).all())
        clocked = data["clocked"][span].sum(axis=0)
        partial = held & (clocked > 0) & (clocked < em.WINDOW_CYCLES)
        steady = freq[span][0]
        if np.any(partial & (favg_window != steady)):
            raise ValueError("window frequency of a held core is not its level's")
        self.held_gated += int(partial.sum())

    def _write_banks(self, path):
        with open(path, "w", encoding="ascii") as out:
            for entry in self.banks:
                coef = np.zeros(16, dtype=np.int64)
                coef[:self.events] = entry.coef
                words = np.concatenate([coef, entry.level_freq,
                                        entry.leak_grid, [entry.ret_frac]])
                out.write("\n".join(f"{int(w):04x}" for w in words) + "\n")

    def _write_stim(self, path, data, bank):
        with open(path, "w", encoding="ascii") as out:
            for cycle in range(len(data["rst_n"])):
                out.write(" ".join([
                    f"{data['rst_n'][cycle]:x}",
                    f"{bank[cycle]:02x}",
                    pack(data["powered"][cycle], 1),
                    pack_nibbles(data["level"][cycle]),
                    pack(data["vforce"][cycle], 16),
                    pack(data["temp"][cycle], 10),
                    pack_nibbles(data["act"][cycle]),
                    pack(data["clocked"][cycle], 1),
                ]) + "\n")

    def _write_expected(self, path, data, bank, closes, flags_of_window):
        """Write close cycle, flags, the bit-exact bank, the float results
        rounded to codes, the per-cycle truth and its bound, level, gated,
        act_unit, its float value in 1/16 codes, the cores whose float
        value is checked and the bank's favg."""
        rst_n = data["rst_n"]
        count = 0
        tables = np.stack([entry.level_freq for entry in self.banks])
        freq = em.frequency_in_force(data["level"], tables[bank])
        with open(path, "w", encoding="ascii") as out:
            for index, close in enumerate(closes):
                span = slice(close - em.WINDOW_CYCLES + 1, close + 1)
                entry = self.banks[bank[min(close + 1, len(bank) - 1)]]
                window = em.window_from_cycles(data["act"][span],
                                               data["vforce"][span],
                                               data["powered"][span],
                                               data["temp"][close],
                                               freq=freq[span],
                                               clocked=data["clocked"][span])
                fixed = em.estimate_fixed(window, entry)
                real = em.estimate_float(window, entry)
                truth = em.dynamic_truth(data["act"][span],
                                         data["vforce"][span], entry.coef)
                bound = em.averaging_bound(data["act"][span],
                                           data["vforce"][span], entry.coef)
                flags = self.flags
                if flags_of_window is not None:
                    flags = flags_of_window(index, flags)

                # Drop checks the float form cannot make
                saturated = (np.any(fixed["power"] >= (1 << 24) - 1)
                             or np.any(fixed["current"] >= (1 << 24) - 1))
                if saturated or np.any(fixed["rail_vavg"] < em.RECIP_VMIN):
                    flags &= ~(FLAG_FLOAT | FLAG_TRUTH)
                unit_checked = em.unit_checked(window, fixed)

                # Sum the level frequency over every powered cycle, whether
                # the clock ran or not, for the predictor's window term
                favg_window = (freq[span] * data["powered"][span]).sum(axis=0) >> 8
                self._count_held_gated(data, span, freq, favg_window)
                unit_real = np.where(unit_checked, real["act_unit"], 0.0)
                if (np.any(rst_n[close + 1:close + 162] == 0)
                        or close + 162 > len(rst_n)):
                    flags |= FLAG_ABORT
                out.write(" ".join([
                    str(close), f"{flags:x}",
                    pack(fixed["activity"], 24),
                    pack(fixed["leakage"], 24),
                    pack(fixed["power"], 24),
                    pack(fixed["current"], 24),
                    pack(fixed["rail_power"], 27),
                    pack(fixed["rail_current"], 27),
                    pack(fixed["rail_vavg"], 16),
                    pack(fixed["rail_scale"], 16),
                    pack(fixed["rail_recip"], 23),
                    pack([fixed["pkg_power"]], 30),
                    pack(np.rint(real["power"]), 32),
                    pack(np.rint(real["current"]), 32),
                    pack(np.rint(real["rail_power"]), 32),
                    pack(np.rint(real["rail_current"]), 32),
                    pack([np.rint(real["pkg_power"])], 32),
                    pack(np.rint(truth), 32),
                    pack(np.ceil(bound) + 1, 32),
                    pack(data["level"][close], 4),
                    pack(window.powered < em.WINDOW_CYCLES, 1),
                    pack(fixed["act_unit"], 24),
                    pack(np.rint(unit_real * 16), 32),
                    pack(unit_checked, 1),
                    pack(favg_window, 16),
                ]) + "\n")
                count += 1
        return count


def rail_volts(builder, codes):
    """Per-rail array from a list cycled over the rails."""
    codes = np.asarray(codes)
    return codes[np.arange(builder.rails) % len(codes)]


def case_dr01(builder):
    """Cores at 1 to 15 clocks per PMU cycle, sparse and dense events."""
    rng = builder.rng
    cores, events = builder.cores, builder.events
    builder.reset(RESET_CYCLES)
    for window in range(12):
        clocks = 1.0 + (np.arange(cores) + window) % 15
        dense = (np.arange(cores)[:, None] + np.arange(events)[None, :]
                 + window) % 2 == 0
        prob = np.where(dense, rng.uniform(0.7, 1.0, (cores, events)),
                        rng.uniform(0.002, 0.05, (cores, events)))
        if window == 11:
            clocks = np.full(cores, 15.0)
            prob = np.ones((cores, events))
        volts = rail_volts(builder, [24000, 32000, 40000, 46000])
        temp = rng.integers(100, 700, cores)
        builder.cycles(em.WINDOW_CYCLES, clocks, prob, vforce=volts,
                       temp=temp)
    builder.bank_for_next_windows(0, 12)


def slew(start, stop, begin, length, count):
    """Linear voltage ramp from start to stop over length cycles."""
    cycle = np.arange(count)
    fraction = np.clip((cycle - begin) / max(length, 1), 0.0, 1.0)
    return np.rint(start + (stop - start) * fraction).astype(np.int64)


def case_dr02(builder):
    """Level changes and voltage slews in mid-window and late in it."""
    rng = builder.rng
    cores, events, rails = builder.cores, builder.events, builder.rails
    builder.reset(RESET_CYCLES)
    prob = np.full((cores, events), 0.6)
    plans = [(128, 6, 12, 0), (64, 12, 4, 60), (200, 2, 15, 40),
             (30, 15, 1, 120), (128, 9, 9, 100), (96, 4, 13, 200),
             (160, 13, 5, 16), (1, 8, 11, 254), (250, 3, 14, 4),
             (255, 14, 2, 1)]
    for change, low, high, ramp in plans:
        level = np.where(np.arange(em.WINDOW_CYCLES)[:, None] < change,
                         low, high)
        level = np.broadcast_to(level, (em.WINDOW_CYCLES, cores)).copy()
        clocks = LEVEL_CLOCKS[level]
        volts = np.empty((em.WINDOW_CYCLES, rails), dtype=np.int64)
        for rail in range(rails):
            volts[:, rail] = slew(LEVEL_VFORCE[low], LEVEL_VFORCE[high],
                                  change, ramp, em.WINDOW_CYCLES)
        builder.cycles(em.WINDOW_CYCLES, clocks, prob, level=level,
                       vforce=volts, temp=rng.integers(200, 600, cores))
    builder.bank_for_next_windows(0, len(plans))


def case_bank(builder):
    """A different table bank for every window."""
    rng = builder.rng
    cores, events = builder.cores, builder.events
    for _ in range(9):
        builder.banks.append(random_bank(rng, events))
    builder.reset(RESET_CYCLES)
    order = [1, 2, 0, 3, 4, 4, 5, 6, 7, 8, 9, 1]
    for _ in order:
        clocks = rng.uniform(1.0, 15.0, cores)
        prob = rng.uniform(0.0, 1.0, (cores, events))
        volts = rng.integers(14000, 50000, builder.rails)
        builder.cycles(em.WINDOW_CYCLES, clocks, prob, vforce=volts,
                       temp=rng.integers(0, 1024, cores))
    for entry in order:
        builder.bank_for_next_windows(entry)


def case_gating(builder):
    """Power-gated and clock-gated cores, also part-way through a window."""
    rng = builder.rng
    cores, events = builder.cores, builder.events
    for ret in (0, 15, 255):
        extra = random_bank(rng, events)
        extra.coef = builder.banks[0].coef
        extra.leak_grid = builder.banks[0].leak_grid
        extra.ret_frac = ret
        builder.banks.append(extra)
    builder.reset(RESET_CYCLES)
    cycle = np.arange(em.WINDOW_CYCLES)[:, None]
    for window in range(10):
        edge = rng.integers(0, em.WINDOW_CYCLES + 1, cores)
        mode = (np.arange(cores) + window) % 5
        powered = np.select(
            [mode[None, :] == 0, mode[None, :] == 1, mode[None, :] == 2,
             mode[None, :] == 3],
            [np.zeros((1, cores)), cycle < edge[None, :],
             cycle >= edge[None, :], np.ones((1, cores))],
            default=(cycle // 16 + window) % 2)
        # Stop the clock of powered cores, and move some to a wake level
        # while it is stopped
        stop = rng.integers(0, em.WINDOW_CYCLES + 1, cores)
        clock_mode = (np.arange(cores) // 2 + window) % 4
        clocked = np.select(
            [clock_mode[None, :] == 0, clock_mode[None, :] == 1,
             clock_mode[None, :] == 2],
            [np.ones((1, cores)), cycle < stop[None, :],
             np.zeros((1, cores))],
            default=cycle >= stop[None, :]).astype(np.int64)
        clocks = rng.uniform(1.0, 15.0, cores)
        wake = rng.choice([0, 15], cores)
        level = np.where((clock_mode[None, :] == 1)
                         & (cycle >= stop[None, :] + 4),
                         wake[None, :], nearest_level(clocks)[None, :])
        builder.cycles(em.WINDOW_CYCLES, clocks,
                       rng.uniform(0.0, 1.0, (cores, events)),
                       powered=powered.astype(np.int64), level=level,
                       vforce=rng.integers(20000, 46000, builder.rails),
                       temp=rng.integers(0, 1024, cores), clocked=clocked)

    # Hold the first core of each rail at level 2 with its clock stopped for
    # the second half of every window, as a core that idles at its wake level
    first = np.arange(cores) % 8 == 0
    for window in range(4):
        clocked = np.where(first[None, :], cycle < 128, 1).astype(np.int64)
        clocks = np.where(first, LEVEL_CLOCKS[2], rng.uniform(1.0, 15.0, cores))
        builder.cycles(em.WINDOW_CYCLES, clocks,
                       rng.uniform(0.2, 1.0, (cores, events)),
                       level=nearest_level(clocks),
                       vforce=np.full(builder.rails, LEVEL_VFORCE[2]),
                       temp=rng.integers(0, 1024, cores), clocked=clocked)
    builder.bank_for_next_windows(1, 3)
    builder.bank_for_next_windows(2, 4)
    builder.bank_for_next_windows(3, 3)
    builder.bank_for_next_windows(0, 4)


def case_reset(builder):
    """Resets in mid-window, in mid-estimate and in a closing cycle.

    Each window is compared if it closes after the reset ends. An estimate
    under way when reset is asserted may be committed before it or
    dropped.
    """
    rng = builder.rng
    cores, events = builder.cores, builder.events

    def run(count):
        builder.cycles(count, rng.uniform(1.0, 15.0, cores),
                       rng.uniform(0.0, 1.0, (cores, events)),
                       vforce=rng.integers(20000, 46000, builder.rails),
                       temp=rng.integers(0, 1024, cores))

    builder.reset(RESET_CYCLES)
    run(2 * em.WINDOW_CYCLES + 100)
    builder.reset(3)
    run(em.WINDOW_CYCLES + 12)
    builder.reset(1)
    run(em.WINDOW_CYCLES - 1)
    builder.reset(2)
    run(2 * em.WINDOW_CYCLES + 3)
    builder.reset(5)
    run(3 * em.WINDOW_CYCLES)

    # One reset cycle right after a close, with the estimate just started
    builder.reset(1)
    run(2 * em.WINDOW_CYCLES)
    builder.bank_for_next_windows(0, 20)


def case_corner(builder):
    """Clamps of the leakage axes and reciprocal, and saturation."""
    rng = builder.rng
    cores, events = builder.cores, builder.events
    hot = random_bank(rng, events)
    hot.coef = np.full(events, 0xFFFF)
    hot.leak_grid = np.full(em.LEAK_ENTRIES, 0xFFFF)
    builder.banks.append(hot)
    builder.reset(RESET_CYCLES)
    corners = [
        (rail_volts(builder, [8000, 12000, 16383, 16384]), 0),
        (rail_volts(builder, [49151, 49152, 60000, 65535]), 1023),
        (rail_volts(builder, [9999, 10000, 10001, 16000]), 127),
        (rail_volts(builder, [65535, 52000, 48000, 65535]), 1023),
        (rail_volts(builder, [20480, 24576, 28672, 45056]), 896),
    ]
    for volts, temp in corners:
        builder.cycles(em.WINDOW_CYCLES, np.full(cores, 15.0),
                       np.ones((cores, events)), vforce=volts,
                       temp=np.full(cores, temp))
    builder.bank_for_next_windows(0, 3)
    builder.bank_for_next_windows(1, 2)


def case_random(builder, windows=24):
    """Random traffic: levels, slews, gating, banks and rare resets."""
    rng = builder.rng
    cores, events, rails = builder.cores, builder.events, builder.rails
    for _ in range(4):
        builder.banks.append(random_bank(rng, events))
    builder.reset(RESET_CYCLES + int(rng.integers(0, 3)))
    level = rng.integers(0, 16, cores)
    volts = LEVEL_VFORCE[level.reshape(rails, -1).max(axis=1)]
    temp = rng.integers(100, 900, cores).astype(np.float64)
    cycle = np.arange(em.WINDOW_CYCLES)[:, None]
    for window in range(windows):
        change = rng.integers(0, em.WINDOW_CYCLES, cores)
        new_level = np.where(rng.random(cores) < 0.4,
                             rng.integers(0, 16, cores), level)
        levels = np.where(cycle < change[None, :], level[None, :],
                          new_level[None, :])
        target = LEVEL_VFORCE[new_level.reshape(rails, -1).max(axis=1)]
        begin = int(rng.integers(0, em.WINDOW_CYCLES))
        length = int(rng.integers(1, 200))
        vforce = np.stack([slew(volts[rail], target[rail], begin, length,
                                em.WINDOW_CYCLES) for rail in range(rails)],
                          axis=1)
        gate = rng.random(cores) < 0.15
        edge = rng.integers(0, em.WINDOW_CYCLES, cores)
        powered = np.where(gate[None, :], cycle < edge[None, :], 1)
        prob = rng.uniform(0.0, 1.0, (cores, events)) ** 2
        temp = np.clip(temp + rng.normal(0, 20, cores), 0, 1023)
        builder.cycles(em.WINDOW_CYCLES, LEVEL_CLOCKS[levels], prob,
                       powered=powered.astype(np.int64), level=levels,
                       vforce=vforce, temp=np.rint(temp).astype(np.int64))
        level = new_level
        volts = vforce[-1]
        if window == windows // 2:
            builder.reset(int(rng.integers(1, 4)))
    builder.bank_for_next_windows(0, 1)
    for _ in range(windows):
        builder.bank_for_next_windows(int(rng.integers(0, 5)))


CASES = {
    "dr01": case_dr01,
    "dr02": case_dr02,
    "bank": case_bank,
    "gating": case_gating,
    "reset": case_reset,
    "corner": case_corner,
    "random_s1": case_random,
    "random_s2": case_random,
}

SEEDS = {"dr01": 11, "dr02": 12, "bank": 13, "gating": 14, "reset": 15,
         "corner": 16, "random_s1": 101, "random_s2": 202}


def main():
    """Write every case for both builds."""
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", help="output folder (default "
                        "$MSK_BUILD_DIR/est)")
    parser.add_argument("--cases", nargs="*", default=list(CASES))
    args = parser.parse_args()

    build_dir = os.environ.get("MSK_BUILD_DIR")
    if args.out:
        out_dir = Path(args.out)
    elif build_dir:
        out_dir = Path(build_dir) / "est"
    else:
        print("gen_est_vectors: MSK_BUILD_DIR is not set and no --out given")
        return 1
    char_dir = Path(build_dir) / "char" if build_dir else out_dir / "char"

    for build in ("large", "small"):
        tables = char_dir / f"tables_{build}.txt"
        if not tables.exists():
            print(f"gen_est_vectors: {tables} is missing, run "
                  "characterize.py first")
            return 1
        char_bank = em.read_tables(tables, em.BUILDS[build]["events"])
        for name in args.cases:
            rng = np.random.default_rng(SEEDS[name])
            builder = Builder(build, rng, char_bank)
            CASES[name](builder)
            folder = out_dir / f"{name}_{build}"
            cycles, windows = builder.write(folder)
            print(f"gen_est_vectors: {name}_{build}: {cycles} cycles, "
                  f"{windows} window closes, {len(builder.banks)} banks, "
                  f"{builder.held_gated} held cores with a stopped clock")
            if name == "gating" and builder.held_gated < 4 * (builder.cores // 8):
                print("gen_est_vectors: the gating case lost its held, "
                      "clock-gated cores")
                return 1
    print("gen_est_vectors: done")
    return 0


if __name__ == "__main__":
    sys.exit(main())
