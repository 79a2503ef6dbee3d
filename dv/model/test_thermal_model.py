#!/usr/bin/env python3
"""Thermal model checks"""

import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model.msk_thermal_model import (  # noqa: E402
    ThermalConfig, ThermalModel, filter_update)

CORES = 4
failures = []


def check(name, condition, detail=""):
    """Record and print one check."""
    print(f"test_thermal_model: {name}: {'ok' if condition else 'FAILED'} "
          f"{detail}")
    if not condition:
        failures.append(name)


def run(model, cfg, cycles, valid=None, code=None, hot=0):
    """Step the model and return the outputs of every cycle."""
    seen = []
    for _ in range(cycles):
        seen.append(model.step(1, np.zeros(CORES, dtype=np.int64)
                               if code is None else code,
                               np.zeros(CORES) if valid is None else valid,
                               hot, cfg))
        valid = None
    return seen


def fresh():
    """A model after one reset cycle."""
    model = ThermalModel(CORES)
    model.step(0, np.zeros(CORES), np.zeros(CORES), 0, ThermalConfig())
    return model


def test_filter():
    """First sample loads, later samples move by the shifted difference."""
    check("first sample", filter_update(0, 300, 3, True) == 300 << 8)
    check("rising step", filter_update(100 << 8, 200, 2, False)
          == (100 << 8) + ((100 << 8) >> 2))
    check("falling floors down", filter_update(200 << 8, 199, 7, False)
          == (200 << 8) - 2)
    check("shift 0 follows", filter_update(5 << 8, 900, 0, False) == 900 << 8)


def test_trip_timing():
    """Sample in t: temp at t+1, trip and cap at t+2."""
    cfg = ThermalConfig(filt_shift=0, trip_limit=500, trip_level=4)
    model = fresh()
    code = np.full(CORES, 600)
    seen = run(model, cfg, 4, valid=np.ones(CORES), code=code)
    check("temp from t+1", seen[0].temp[0] == 0 and seen[1].temp[0] == 600)
    check("trip from t+2", not seen[1].trip[0] and seen[2].trip[0])
    check("cap from t+2", seen[1].cap[0] == 15 and seen[2].cap[0] == 4)
    check("one trip_set pulse",
          seen[2].trip_set[0] and not seen[3].trip_set[0])
    later = run(model, replace(cfg, trip_limit=601), 2)
    check("limit change acts the next cycle",
          later[0].trip[0] and not later[1].trip[0])


def test_critical():
    """Critical from t+1, caps 0 from t+2, latched until reset."""
    cfg = ThermalConfig(crit_limit=700)
    model = fresh()
    valid = np.array([0, 1, 0, 0])
    seen = run(model, cfg, 3, valid=valid, code=np.full(CORES, 700))
    check("critical at t+1", not seen[0].critical and seen[1].critical)
    check("critical_set one pulse",
          seen[1].critical_set and not seen[2].critical_set)
    check("caps 0 at t+2", seen[1].cap[0] == 15 and np.all(seen[2].cap == 0))
    seen = run(model, cfg, 3, valid=np.ones(CORES), code=np.zeros(CORES))
    check("latched", all(out.critical for out in seen))
    model.step(0, np.zeros(CORES), np.zeros(CORES), 0, cfg)
    check("reset clears", not model.outputs().critical)


def test_critical_warm_reset():
    """A reset of the block alone keeps the shutdown, a power-on reset clears it."""
    cfg = ThermalConfig(crit_limit=700)
    low = replace(cfg, crit_limit=1023)
    model = fresh()
    run(model, cfg, 3, valid=np.ones(CORES), code=np.full(CORES, 800))
    seen = [model.step(0, np.full(CORES, 1023), np.ones(CORES), 0, low,
                       warm_rst=1) for _ in range(3)]
    check("kept in every warm reset cycle",
          all(out.critical and np.all(out.cap == 0) for out in seen))
    seen = run(model, low, 3, valid=np.ones(CORES), code=np.zeros(CORES))
    check("kept after the warm reset", all(out.critical for out in seen))
    check("caps 0 after the warm reset",
          all(np.all(out.cap == 0) for out in seen))
    check("no critical_set after the warm reset",
          not any(out.critical_set for out in seen))
    seen = run(model, cfg, 3, valid=np.ones(CORES), code=np.full(CORES, 800))
    check("no critical_set for a further critical sample",
          not any(out.critical_set for out in seen))
    model.step(0, np.zeros(CORES), np.zeros(CORES), 0, low, warm_rst=0)
    check("power-on reset clears", not model.outputs().critical
          and np.all(model.outputs().cap == 15))
    model.step(0, np.full(CORES, 1023), np.ones(CORES), 0, low, warm_rst=1)
    check("warm reset takes no sample", not model.outputs().critical)


def test_ext_hot():
    """Rise at t+3, active through u+2+hold, low at u+3+hold."""
    hold = 5
    cfg = ThermalConfig(hot_level=6, hot_hold=hold)
    model = fresh()
    seen = run(model, cfg, 4, hot=1)
    check("ext_hot from t+3", [o.ext_hot for o in seen] == [0, 0, 0, 1])
    check("hot cap from t+3", seen[2].cap[0] == 15 and seen[3].cap[0] == 6)
    check("ext_hot_set at t+3", seen[3].ext_hot_set == 1)
    seen = run(model, cfg, hold + 6, hot=0)
    levels = [o.ext_hot for o in seen]
    check("ext_hot through u+2+hold", all(levels[:hold + 3])
          and not any(levels[hold + 3:]), str(levels))


def main():
    """Run every check."""
    test_filter()
    test_trip_timing()
    test_critical()
    test_critical_warm_reset()
    test_ext_hot()
    if failures:
        print(f"test_thermal_model: {len(failures)} checks FAILED")
        return 1
    print("test_thermal_model: all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
