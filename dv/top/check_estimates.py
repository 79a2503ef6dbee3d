#!/usr/bin/env python3
"""Offline check of the estimates read by the top-level tests."""

import argparse
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import msk_est_model as em  # noqa: E402

CORE_FIELDS = ("power", "current", "activity", "leakage")
RAIL_FIELDS = ("power", "current", "vavg", "scale", "recip")
RAIL_KEYS = {"power": "rail_power", "current": "rail_current",
             "vavg": "rail_vavg", "scale": "rail_scale",
             "recip": "rail_recip"}
FLOAT_FIELDS = {"power", "current", "rail_power", "rail_current",
                "pkg_power"}


class Log:
    """Parsed window log of one test run."""

    def __init__(self, path):
        self.path = path
        self.banks = {}
        self.windows = {}
        self.results = []
        self.units = []
        self.num_cores = 0
        self.num_rails = 0
        self.num_events = 0
        self._parse()

    def _parse(self):
        segment = 0
        window = None
        with open(self.path, encoding="ascii") as source:
            for line in source:
                words = line.split()
                if not words:
                    continue
                kind = words[0]
                if kind == "build":
                    self.num_cores = int(words[3])
                    self.num_rails = int(words[5])
                    self.num_events = int(words[7])
                elif kind == "bank":
                    self._parse_bank(words)
                elif kind == "reset":
                    segment += 1
                elif kind == "window":
                    window = {
                        "bank": int(words[5]),
                        "vsum": np.zeros(self.num_rails, dtype=np.int64),
                        "v2sum": np.zeros(self.num_rails, dtype=np.int64),
                        "steady": True,
                        "temp": np.zeros(self.num_cores, dtype=np.int64),
                        "powered": np.zeros(self.num_cores, dtype=np.int64),
                        "fsum": np.zeros(self.num_cores, dtype=np.int64),
                        "counts": np.zeros((self.num_cores, self.num_events),
                                           dtype=np.int64),
                    }
                    self.windows[(segment, int(words[1]))] = window
                elif kind == "rail" and window is not None:
                    rail = int(words[1])
                    window["vsum"][rail] = int(words[3])
                    window["v2sum"][rail] = int(words[5])
                    window["steady"] &= words[7] == "1"
                elif kind == "core" and window is not None:
                    core = int(words[1])
                    window["powered"][core] = int(words[3])
                    window["temp"][core] = int(words[5])
                    window["counts"][core] = [int(w) for w in words[7:]]
                elif kind == "fsum" and window is not None:
                    window["fsum"][:] = [int(w) for w in words[1:]]
                elif kind == "result":
                    self.results.append((segment, words))
                elif kind == "estunit":
                    self.units.append((segment, int(words[1]),
                                       [int(w) for w in words[2:]]))

    def _parse_bank(self, words):
        tag = int(words[1])
        bank = self.banks.setdefault(tag, {})
        if words[2] == "ret":
            bank["ret"] = int(words[3])
            bank["coef"] = [int(w) for w in words[5:]]
        else:
            bank[words[2]] = [int(w) for w in words[3:]]

    def bank(self, tag):
        """Return a reference-model bank for a logged tag."""
        data = self.banks[tag]
        return em.Bank(coef=data["coef"], level_freq=data["freq"],
                       leak_grid=data["leak"], ret_frac=data["ret"])


def expected_values(words):
    """Return (label, [(model key, index, seen)]) for one result line."""
    window_index = int(words[1])
    kind = words[2]
    checks = []
    if kind == "pkg":
        checks.append(("pkg_power", None, int(words[4])))
        label = f"window {window_index} package"
    elif kind == "rail":
        rail = int(words[3])
        for position, name in enumerate(RAIL_FIELDS):
            seen = int(words[5 + 2 * position])
            checks.append((RAIL_KEYS[name], rail, seen))
        label = f"window {window_index} rail {rail}"
    else:
        core = int(words[3])
        for position, name in enumerate(CORE_FIELDS):
            checks.append((name, core, int(words[5 + 2 * position])))
        label = f"window {window_index} core {core}"
    return window_index, label, checks


class Estimates:
    """Fixed-point and float64 estimates of the logged windows."""

    def __init__(self, log):
        self.log = log
        self.cache = {}

    def get(self, key):
        """(window inputs, fixed, float) of a window, or None."""
        window = self.log.windows.get(key)
        if window is None:
            return None
        if key not in self.cache:
            inputs = em.Window(counts=window["counts"],
                               powered=window["powered"],
                               vsum=window["vsum"], v2sum=window["v2sum"],
                               temp=window["temp"], fsum=window["fsum"])
            bank = self.log.bank(window["bank"])
            self.cache[key] = (inputs, em.estimate_fixed(inputs, bank),
                               em.estimate_float(inputs, bank))
        return self.cache[key]


def check_units(log, estimates):
    """Compare the logged act_unit of every committed window bit-exact and
    with the float64 form; return (checked, failures, worst ratio)."""
    checked = 0
    failures = []
    worst = 0.0
    for segment, window_index, seen in log.units:
        label = f"window {window_index} act_unit"
        found = estimates.get((segment, window_index))
        if found is None:
            failures.append(f"{label}: no logged inputs")
            continue
        inputs, fixed, flt = found
        keep = em.unit_checked(inputs, fixed)
        allowed = em.unit_tolerance(np.where(keep, flt["act_unit"], 0.0))
        for core, value in enumerate(seen):
            checked += 1
            model = int(fixed["act_unit"][core])
            if value != model:
                failures.append(f"{label} core {core}: read {value}, "
                                f"model {model}")
            if keep[core]:
                ratio = abs(value - flt["act_unit"][core]) / allowed[core]
                worst = max(worst, ratio)
                if ratio > 1.0:
                    failures.append(f"{label} core {core}: read {value}, "
                                    f"float model "
                                    f"{flt['act_unit'][core]:.1f}")
    return checked, failures, worst


def check_log(log, tolerance):
    """Compare every result of one log; return (checked, exact, failures)."""
    checked = exact = 0
    failures = []
    worst = 0.0
    estimates = Estimates(log)
    for segment, words in log.results:
        window_index, label, checks = expected_values(words)
        key = (segment, window_index)
        window = log.windows.get(key)
        found = estimates.get(key)
        if found is None:
            failures.append(f"{label}: no logged inputs")
            continue
        _, fixed, flt = found
        for name, index, seen in checks:
            model = fixed[name] if index is None else fixed[name][index]
            checked += 1
            if window["steady"]:
                exact += 1
                if int(model) != seen:
                    failures.append(f"{label} {name}: read {seen}, "
                                    f"model {int(model)} (bank "
                                    f"{window['bank']})")
            if name in FLOAT_FIELDS:
                real = flt[name] if index is None else flt[name][index]
                error = abs(seen - float(real))
                worst = max(worst, error)
                if error > tolerance:
                    failures.append(f"{label} {name}: read {seen}, float "
                                    f"model {float(real):.1f}, off by "
                                    f"{error / 65536:.4f} above the "
                                    f"{tolerance / 65536:.4f} allowed")
    return checked, exact, failures, worst


def main():
    """Check the logs of the named tests."""
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("tests", nargs="+", help="test names, as logged")
    parser.add_argument("--min-exact", type=int, default=20,
                        help="fewest bit-exact comparisons per log")
    args = parser.parse_args()

    build_dir = os.environ.get("MSK_BUILD_DIR")
    if not build_dir:
        print("check_estimates: MSK_BUILD_DIR is not set")
        return 1
    tolerance = em.float_tolerance_lsb()
    failed = False
    for test in args.tests:
        paths = sorted((Path(build_dir) / "top").glob(f"{test}_*.log"))
        if not paths:
            print(f"check_estimates: no log of test {test}")
            failed = True
            continue
        for path in paths:
            print(f"check_estimates: {path.name}")
            log = Log(path)
            checked, exact, failures, worst = check_log(log, tolerance)
            units, unit_failures, unit_worst = check_units(log,
                                                           Estimates(log))
            failures += unit_failures
            print(f"check_estimates: {path.name}: {checked} values, {exact} "
                  f"bit-exact, worst float deviation {worst / 65536:.4f} "
                  f"W or A, {units} act_unit values bit-exact checked, "
                  f"worst {unit_worst:.3f} of the float bound, "
                  f"{len(failures)} failures")
            for text in failures[:20]:
                print(f"check_estimates: FAIL {text}")
            if units < args.min_exact:
                print(f"check_estimates: fewer than {args.min_exact} "
                      "act_unit comparisons")
                failed = True
            if failures or checked == 0 or exact < args.min_exact:
                if exact < args.min_exact:
                    print(f"check_estimates: fewer than {args.min_exact} "
                          "bit-exact comparisons")
                failed = True
    print("check_estimates: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
