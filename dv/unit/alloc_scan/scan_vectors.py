#!/usr/bin/env python3
"""Demand scan test vectors"""

import os
import random
import sys
import zlib
from pathlib import Path

BUILDS = {"large": {"cores": 64, "rails": 8}, "small": {"cores": 16, "rails": 2}}

POWER_W = 24
CLASS_W = 4
KEY_W = 30
RANK_W = 6
RECIP_W = 17
SHIFT_W = 5
POWER_MAX = (1 << POWER_W) - 1
RESET_CYCLES = 3

# Entry fields of the demand bank, most significant first
ENTRY_FIELDS = (
    ("demand", POWER_W), ("hold", POWER_W), ("raise", POWER_W),
    ("saving", POWER_W), ("class_id", CLASS_W), ("equal_key", KEY_W),
    ("priority_key", KEY_W), ("rail_key", KEY_W), ("power_key", KEY_W),
    ("gradient_key", KEY_W), ("power_cut_key", KEY_W),
    ("gradient_cut_key", KEY_W), ("power_rank", RANK_W),
    ("power_cut_rank", RANK_W), ("gradient_rank", RANK_W),
    ("gradient_cut_rank", RANK_W), ("can_raise", 1), ("can_cut", 1))
ENTRY_W = sum(width for _, width in ENTRY_FIELDS)

# Input fields of one start, in the order of a stimulus line
INPUT_FIELDS = (("dm", POWER_W), ("fd", POWER_W), ("qh", POWER_W),
                ("qu", POWER_W), ("qd", POWER_W), ("pw", POWER_W),
                ("pwp", POWER_W), ("cl", CLASS_W), ("ua", 1), ("da", 1),
                ("lift", 1))
RAIL_HOLD_W = POWER_W + 3


def scan_length(cores):
    """Cycles from start to the complete shadow bank, from the chapter."""
    return cores + 3


def pos(value):
    return max(value, 0)


def recip(total):
    """recip(H) of the chapter: seed table and two Newton steps."""
    if total == 0:
        return 0, 0
    shift = total.bit_length() - 1
    mant = total << (29 - shift)
    x = (mant >> 14) + 1
    y = (1 << 22) // (33 + ((mant >> 24) & 31))
    for _ in range(2):
        p = ((x * y) >> 16) + 1
        y = (y * ((1 << 17) - p)) >> 16
    return y, shift


def demand_bank(inputs, cores, rails):
    """Shadow bank of the chapter's demand pass and scan."""
    per_rail = cores // rails
    dm, fd, qh, qu, qd = (inputs[k] for k in ("dm", "fd", "qh", "qu", "qd"))
    pw, pwp, cl = inputs["pw"], inputs["pwp"], inputs["cl"]
    ua, da = inputs["ua"], inputs["da"]
    lift = inputs["lift"]

    h = [pos(dm[c] - fd[c]) for c in range(cores)]
    hh = [pos(qh[c] - fd[c]) for c in range(cores)]
    hu = [pos(qu[c] - fd[c]) for c in range(cores)]
    hd = [pos(qd[c] - fd[c]) for c in range(cores)]
    cu = [pos(hu[c] - hh[c]) for c in range(cores)]
    sv = [pos(hh[c] - hd[c]) for c in range(cores)]
    gr = [pw[c] - pwp[c] for c in range(cores)]

    # Keys of the four orders, "not ua" giving 1 for false
    orders = {
        "power_raise": [(1 - ua[c], pw[c], c) for c in range(cores)],
        "power_cut": [(da[c], pw[c], c) for c in range(cores)],
        "gradient_raise": [(1 - ua[c], gr[c], pw[c], c) for c in range(cores)],
        "gradient_cut": [(da[c], gr[c], pw[c], c) for c in range(cores)],
    }

    entries = []
    for c in range(cores):
        lesser = [min(h[j], h[c]) for j in range(cores)]
        rail = c // per_rail
        before = {name: [key[j] < key[c] for j in range(cores)]
                  for name, key in orders.items()}
        after = {name: [key[j] > key[c] for j in range(cores)]
                 for name, key in orders.items()}
        entry = {
            "demand": h[c], "hold": hh[c], "raise": hu[c], "saving": sv[c],
            "class_id": cl[c],
            "equal_key": sum(lesser),
            "priority_key": sum(h[j] for j in range(cores) if cl[j] < cl[c])
            + sum(lesser[j] for j in range(cores) if cl[j] == cl[c]),
            "rail_key": sum(lesser[j] for j in range(cores)
                            if j // per_rail == rail),
            "power_rank": sum(before["power_raise"]),
            "power_cut_rank": sum(before["power_cut"]),
            "gradient_rank": sum(before["gradient_raise"]),
            "gradient_cut_rank": sum(before["gradient_cut"]),
            "power_key": sum(cu[j] for j in range(cores)
                             if j == c or before["power_raise"][j]),
            "gradient_key": sum(cu[j] for j in range(cores)
                                if j == c or before["gradient_raise"][j]),
            "power_cut_key": sum(sv[j] for j in range(cores)
                                 if after["power_cut"][j]),
            "gradient_cut_key": sum(sv[j] for j in range(cores)
                                    if after["gradient_cut"][j]),
            "can_raise": ua[c], "can_cut": da[c],
        }
        entries.append(entry)
    total = sum(h)
    y, n = recip(total)
    # Cheapest raise that lifts no rail, and each rail's held sum
    level_costs = [cu[c] for c in range(cores) if ua[c] and not lift[c]]
    cheap = min(level_costs) if level_costs else POWER_MAX
    rail_hold = [sum(hh[c] for c in range(r * per_rail, (r + 1) * per_rail))
                 for r in range(rails)]
    return {"entries": entries, "H": total, "HH": sum(hh), "y": y, "n": n,
            "mc": cheap, "HR": rail_hold}


def zero_bank(cores, rails):
    entries = [{name: 0 for name, _ in ENTRY_FIELDS} for _ in range(cores)]
    return {"entries": entries, "H": 0, "HH": 0, "y": 0, "n": 0, "mc": 0,
            "HR": [0] * rails}


def pack(values, width):
    """Hex of the values concatenated with index 0 lowest."""
    total = 0
    for index, value in enumerate(values):
        if not 0 <= value < (1 << width):
            raise ValueError(f"value {value} does not fit {width} bits")
        total |= value << (index * width)
    return f"{total:0{(len(values) * width + 3) // 4}x}"


def pack_entry(entry):
    value = 0
    for name, width in ENTRY_FIELDS:
        if not 0 <= entry[name] < (1 << width):
            raise ValueError(f"{name} {entry[name]} does not fit {width} bits")
        value = (value << width) | entry[name]
    return value


def bank_line(bank):
    words = [pack([pack_entry(e) for e in bank["entries"]], ENTRY_W)]
    words += [f"{bank[k]:x}" for k in ("H", "HH", "y", "n", "mc")]
    words.append(pack(bank["HR"], RAIL_HOLD_W))
    return "b " + " ".join(words)


# Input sets
def random_inputs(rng, cores):
    inputs = {name: [rng.randrange(1 << width) for _ in range(cores)]
              for name, width in INPUT_FIELDS}
    return inputs


def near_floor_inputs(rng, cores):
    """Prices within a few codes of the floor price, so every clamp acts."""
    fd = [rng.randrange(4, POWER_MAX - 4) for _ in range(cores)]
    near = [[f + rng.randint(-3, 3) for f in fd] for _ in range(4)]
    return {"dm": near[0], "fd": fd, "qh": near[1], "qu": near[2],
            "qd": near[3],
            "pw": [rng.randrange(3) for _ in range(cores)],
            "pwp": [rng.randrange(3) for _ in range(cores)],
            "cl": [rng.randrange(3) for _ in range(cores)],
            "ua": [rng.randrange(2) for _ in range(cores)],
            "da": [rng.randrange(2) for _ in range(cores)],
            "lift": [rng.randrange(2) for _ in range(cores)]}


def tie_inputs(rng, cores):
    """Few distinct values, so that minimums, classes and orders tie."""
    small = lambda top: [rng.randrange(top) for _ in range(cores)]
    return {"dm": [v + 4 for v in small(4)], "fd": [4] * cores,
            "qh": [v + 3 for v in small(3)], "qu": [v + 3 for v in small(4)],
            "qd": [v + 3 for v in small(3)], "pw": small(2), "pwp": small(2),
            "cl": small(2), "ua": small(2), "da": small(2),
            "lift": small(2)}


def full_inputs(cores):
    """Largest demand on every core, every order a tie broken by index."""
    return {"dm": [POWER_MAX] * cores, "fd": [0] * cores,
            "qh": [POWER_MAX] * cores, "qu": [POWER_MAX] * cores,
            "qd": [0] * cores, "pw": [POWER_MAX] * cores,
            "pwp": [POWER_MAX] * cores, "cl": [(1 << CLASS_W) - 1] * cores,
            "ua": [1] * cores, "da": [1] * cores, "lift": [0] * cores}


def zero_inputs(cores):
    return {name: [0] * cores for name, _ in INPUT_FIELDS}


def extreme_inputs(rng, cores):
    """Largest and smallest gradients and classes, largest raises."""
    inputs = random_inputs(rng, cores)
    for c in range(cores):
        if rng.randrange(2):
            inputs["pw"][c], inputs["pwp"][c] = POWER_MAX, 0
        else:
            inputs["pw"][c], inputs["pwp"][c] = 0, POWER_MAX
        inputs["cl"][c] = rng.choice((0, (1 << CLASS_W) - 1))
        inputs["fd"][c] = 0
        inputs["qu"][c] = POWER_MAX
        inputs["qh"][c] = rng.randrange(2)
    return inputs


def single_inputs(rng, cores):
    """One core with a power-of-two demand, the rest with none."""
    inputs = zero_inputs(cores)
    core = rng.randrange(cores)
    inputs["dm"][core] = 1 << rng.randrange(POWER_W)
    return inputs


class Sequence:
    """Per-cycle stimulus and expected outputs of one build."""

    def __init__(self, cores, rails, rng):
        self.cores = cores
        self.rails = rails
        self.rng = rng
        self.scan_len = scan_length(cores)
        self.stim = []
        self.exp = []
        self.inputs = zero_inputs(cores)
        self.changed = True
        self.bank = None
        self.bank_new = False
        self.shadow = None
        self.step = None
        self.started = []
        self.swapped = False
        self.goals = {"swap_at_length": 0, "swap_held": 0, "start_after_swap": 0,
                      "reset_mid_scan": 0, "reset_when_done": 0,
                      "hold_at_start": 0, "scans": 0,
                      "cut_keys_differ": 0, "wide_cut_key": 0}

    @property
    def busy(self):
        return self.step is not None and self.step != 0

    def cycle(self, rst_n=1, start=0, hold=0, inputs=None):
        """One cycle: the inputs, the outputs expected in it, the next state."""
        if inputs is not None:
            self.inputs = inputs
            self.changed = True
        if start and self.busy:
            raise ValueError("start while busy")
        if self.changed:
            self.stim.append("d " + " ".join(
                pack(self.inputs[name], width)
                for name, width in INPUT_FIELDS))
            self.changed = False
        self.stim.append(f"s {rst_n} {start} {hold}")

        if self.bank_new:
            self.exp.append(bank_line(self.bank))
            self.bank_new = False
        if self.step is None:
            self.exp.append("e 0 0")
        else:
            self.exp.append(f"e 1 {int(self.busy)}")

        # State after this cycle
        swapped, self.swapped = self.swapped, False
        if not rst_n:
            if self.step:
                self.goals["reset_mid_scan"] += 1
                if self.step == self.scan_len:
                    self.goals["reset_when_done"] += 1
            self.step = 0
            self.set_bank(zero_bank(self.cores, self.rails))
        elif start:
            self.step = 1
            self.shadow = demand_bank(self.inputs, self.cores, self.rails)
            self.started.append(self.inputs)
            self.goals["scans"] += 1
            self.goals["hold_at_start"] += hold
            self.goals["start_after_swap"] += swapped

            # Count scans whose cut orders part, and cut keys past a price
            entries = self.shadow["entries"]
            self.goals["cut_keys_differ"] += any(
                e["power_cut_key"] != e["gradient_cut_key"] for e in entries)
            self.goals["wide_cut_key"] += any(
                max(e["power_cut_key"], e["gradient_cut_key"]) > POWER_MAX
                for e in entries)
        elif self.step == self.scan_len and not hold:
            self.step = 0
            self.set_bank(self.shadow)
            self.swapped = True
        elif self.busy and self.step != self.scan_len:
            self.step += 1

    def set_bank(self, bank):
        if bank != self.bank:
            self.bank_new = True
        self.bank = bank

    def reset(self):
        for _ in range(RESET_CYCLES):
            self.cycle(rst_n=0, hold=self.rng.randrange(2),
                       inputs=random_inputs(self.rng, self.cores))

    def idle(self, count, hold=None):
        for _ in range(count):
            self.cycle(hold=self.rng.randrange(2) if hold is None else hold)

    def scan(self, inputs, hold_from=None, hold_until=None, scramble=True,
             hold_rate=0.0, reset_at=None):
        """One scan from its start cycle to the cycle after its swap.

        Hold is high from hold_from to hold_until cycles after start, and
        high at random with hold_rate elsewhere. A reset at reset_at cycles
        after start ends the scan.
        """
        offset = 0
        while True:
            if offset == 0:
                start, data = 1, inputs
            else:
                start = 0
                data = (random_inputs(self.rng, self.cores)
                        if scramble and self.rng.random() < 0.3 else None)
            hold = int(self.rng.random() < hold_rate)
            if hold_from is not None and hold_from <= offset <= hold_until:
                hold = 1
            if offset == reset_at:
                self.cycle(rst_n=0, hold=hold, inputs=data)
                self.cycle(rst_n=0, hold=hold)
                return
            was_done = self.step == self.scan_len
            self.cycle(start=start, hold=hold, inputs=data)
            if offset > 0 and self.step == 0:
                if was_done and offset == self.scan_len:
                    self.goals["swap_at_length"] += 1
                elif was_done:
                    self.goals["swap_held"] += 1
                return
            offset += 1
            if offset > 10 * self.scan_len + 100:
                raise RuntimeError("scan never swaps")


def build_sequence(cores, rails, seed):
    rng = random.Random(seed)
    seq = Sequence(cores, rails, rng)
    length = seq.scan_len
    seq.reset()
    seq.idle(3, hold=0)

    # Swap in the completion cycle, then right after it start again
    seq.scan(zero_inputs(cores))
    seq.scan(random_inputs(rng, cores), hold_from=0, hold_until=length + 6)
    seq.idle(2)
    seq.scan(full_inputs(cores), hold_from=length - 2, hold_until=length)
    seq.idle(1, hold=0)
    seq.scan(tie_inputs(rng, cores), hold_rate=0.5)
    seq.scan(near_floor_inputs(rng, cores), hold_rate=0.3)
    seq.idle(4)
    seq.scan(extreme_inputs(rng, cores))
    seq.scan(single_inputs(rng, cores), hold_from=length, hold_until=length)

    # Resets in the middle of a scan and in its completion cycle
    seq.scan(random_inputs(rng, cores), reset_at=rng.randrange(2, length))
    seq.scan(random_inputs(rng, cores), hold_from=length - 1,
             hold_until=length + 3, reset_at=length + 2)
    seq.idle(2, hold=0)
    seq.scan(random_inputs(rng, cores), reset_at=1)
    seq.scan(tie_inputs(rng, cores))

    # Mixed scans
    makers = (lambda: random_inputs(rng, cores),
              lambda: near_floor_inputs(rng, cores),
              lambda: tie_inputs(rng, cores),
              lambda: extreme_inputs(rng, cores),
              lambda: single_inputs(rng, cores))
    for index in range(20):
        seq.idle(rng.randrange(3))
        seq.scan(makers[index % len(makers)](), hold_rate=rng.random() * 0.8)
    seq.idle(4)
    return seq


def branch_goals(seq_inputs):
    """Count the clamp branches of cu and sv and the ties that the inputs reach."""
    counts = {"cu_zero": 0, "cu_from_floor": 0, "cu_gap": 0,
              "sv_zero": 0, "sv_hold": 0, "sv_gap": 0,
              "power_tie": 0, "gradient_tie": 0, "negative_gradient": 0,
              "raise_split": 0, "cut_split": 0, "no_level_raise": 0,
              "level_raise": 0}
    for inputs in seq_inputs:
        cores = len(inputs["dm"])
        level = [inputs["ua"][c] and not inputs["lift"][c] for c in range(cores)]
        counts["level_raise" if any(level) else "no_level_raise"] += 1
        for c in range(cores):
            fd, qh, qu, qd = (inputs[k][c] for k in ("fd", "qh", "qu", "qd"))
            if qu < fd:
                counts["cu_zero"] += 1
            elif qh < fd:
                counts["cu_from_floor"] += 1
            else:
                counts["cu_gap"] += 1
            if qh < fd:
                counts["sv_zero"] += 1
            elif qd < fd:
                counts["sv_hold"] += 1
            else:
                counts["sv_gap"] += 1
            gr = inputs["pw"][c] - inputs["pwp"][c]
            counts["negative_gradient"] += gr < 0
            for j in range(c):
                counts["raise_split"] += inputs["ua"][j] != inputs["ua"][c]
                counts["cut_split"] += inputs["da"][j] != inputs["da"][c]
                if inputs["pw"][j] == inputs["pw"][c]:
                    counts["power_tie"] += 1
                    if inputs["pwp"][j] == inputs["pwp"][c]:
                        counts["gradient_tie"] += 1
    return counts


def recip_values(rng):
    """Demand totals for the reciprocal: every mantissa class and small total."""
    values = list(range(1 << 16))
    for high in range(1 << 15, 1 << 16):
        shift = 15 + high % 15
        mant = (high << 14) | rng.randrange(1 << 14)
        values.append(mant >> (29 - shift))
    values += [(1 << KEY_W) - 1] + [1 << k for k in range(KEY_W)]
    values += [rng.randrange(1 << KEY_W) for _ in range(4096)]
    return values


def write_recip(case_dir, rng):
    values = recip_values(rng)
    case_dir.mkdir(parents=True, exist_ok=True)
    bound_faults = 0
    with open(case_dir / "stim", "w") as stim, open(case_dir / "exp", "w") as exp:
        for total in values:
            y, n = recip(total)
            if total and y > (1 << 46) // (total << (29 - n)):
                bound_faults += 1
            if not (0 <= y < (1 << RECIP_W) and 0 <= n < (1 << SHIFT_W)):
                raise ValueError(f"recip({total}) = ({y}, {n}) does not fit")
            stim.write(f"{total:x}\n")
            exp.write(f"{y:x} {n:x}\n")
    return len(values), bound_faults


def main():
    build_dir = Path(os.environ.get("MSK_BUILD_DIR", "build/test")) / "alloc_scan"
    faults = 0
    for build, sizes in BUILDS.items():
        case = f"scan_{build}"
        seq = build_sequence(sizes["cores"], sizes["rails"],
                             zlib.crc32(case.encode()))
        case_dir = build_dir / case
        case_dir.mkdir(parents=True, exist_ok=True)
        (case_dir / "stim").write_text("\n".join(seq.stim) + "\n")
        (case_dir / "exp").write_text("\n".join(seq.exp) + "\n")

        reached = dict(seq.goals)
        reached.update(branch_goals(seq.started))
        summary = ", ".join(f"{k} {v}" for k, v in reached.items())
        print(f"scan_vectors: {case}: {len(seq.exp)} cycles, "
              f"scan length {seq.scan_len}, {summary}")
        missed = [k for k, v in reached.items() if v == 0]
        if missed:
            faults += 1
            print(f"scan_vectors: {case} never reaches {', '.join(missed)}")

    count, bound_faults = write_recip(build_dir / "recip",
                                      random.Random(zlib.crc32(b"recip")))
    print(f"scan_vectors: recip: {count} totals, "
          f"{bound_faults} above 2^46 / m")
    if bound_faults:
        faults += 1
    print("TEST PASSED" if not faults else "TEST FAILED")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
