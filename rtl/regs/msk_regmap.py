#!/usr/bin/env python3
"""Mudskipper-PMU register map"""

import argparse
import os
import re
import sys
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER_PATH = ROOT / "rtl" / "include" / "msk_pmu_regs.h"
PACKAGE_PATH = ROOT / "rtl" / "regs" / "msk_regmap_pkg.sv"
DOC_PATH = ROOT / "doc" / "interface.rst"
SCRIPT_NAME = "rtl/regs/msk_regmap.py"

BUILDS = {
    "large": {"NUM_CORES": 64, "NUM_RAILS": 8, "NUM_EVENTS": 16},
    "small": {"NUM_CORES": 16, "NUM_RAILS": 2, "NUM_EVENTS": 8},
}
CONSTANTS = {"NUM_LEVELS": 16, "LEAK_ENTRIES": 81}

ID_MAGIC = 0x4D53
ID_VERSION = 0x0100
OBS_WAIT_STATES = 2
TEL_WAIT_STATES_MAX = 5


@dataclass
class IndexReset:
    """Reset value of an array entry that rises with its index."""
    base: int
    step: int

    def at(self, index):
        return self.base + self.step * index


@dataclass
class Field:
    name: str
    msb: int
    lsb: int
    access: str
    reset: object
    meaning: str
    # Bits of a per-core or per-rail vector: bit i of word w is element
    # w * (msb - lsb + 1) + i, and bits of absent elements do not exist.
    elements: str = ""
    # W1C bits that clear a fault held by its unit (sequencer or idle states)
    # instead of a sticky bit of the register block.
    fault_clear: bool = False

    @property
    def width(self):
        return self.msb - self.lsb + 1

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb

    def reset_value(self, build, index=0):
        if isinstance(self.reset, IndexReset):
            return self.reset.at(index)
        if callable(self.reset):
            return self.reset(build)
        return self.reset

    def bits_text(self):
        if self.msb == self.lsb:
            return f"[{self.lsb}]"
        return f"[{self.msb}:{self.lsb}]"


@dataclass
class Register:
    name: str
    offset: int
    fields: list
    summary: str
    count: object = None
    stride: int = 4
    index: str = "n"
    slow: bool = False
    table: bool = False
    # Read through the telemetry unit's port, with its own wait states
    tel: bool = False

    def entries(self, build):
        if self.count is None:
            return 1
        if isinstance(self.count, int):
            return self.count
        name, divisor = self.count
        total = build[name] if name in build else CONSTANTS[name]
        return (total + divisor - 1) // divisor

    def max_entries(self):
        return self.entries(BUILDS["large"])

    def count_text(self):
        if self.count is None:
            return ""
        if isinstance(self.count, int):
            return str(self.count)
        name, divisor = self.count
        if divisor == 1:
            return name
        if name == "NUM_CORES" and divisor == 32:
            return "NUM_CORES / 32, rounded up"
        return f"{name} / {divisor}"

    def address(self, index=0):
        return self.offset + self.stride * index

    def writable(self):
        return any(f.access in ("RW", "RWL", "W1C", "WO") for f in self.fields)


def build_value(key):
    return lambda build: build[key]


def bits(name, msb, lsb, access, reset, meaning, **extra):
    return Field(name, msb, lsb, access, reset, meaning, **extra)


def describe():
    """Return the register groups as (title, note, registers)."""
    groups = []

    # Identification and control
    groups.append(("Identification and control", "", [
        Register("ID", 0x0000, [
            bits("VERSION", 15, 0, "RO", ID_VERSION,
                 "register map version 1.0"),
            bits("MAGIC", 31, 16, "RO", ID_MAGIC, "block identifier"),
        ], "identification"),
        Register("BUILD", 0x0004, [
            bits("CORES", 7, 0, "RO", build_value("NUM_CORES"), "NUM_CORES"),
            bits("RAILS", 15, 8, "RO", build_value("NUM_RAILS"), "NUM_RAILS"),
            bits("EVENTS", 23, 16, "RO", build_value("NUM_EVENTS"),
                 "NUM_EVENTS"),
            bits("LEVELS", 31, 24, "RO", 16, "operating levels per core"),
        ], "build parameters"),
        Register("CTRL", 0x0008, [
            bits("LOOP_EN", 0, 0, "RW", 0,
                 "capping loop enable, refused while OP_TABLE_OK is 0 (cfg.loop_en)"),
            bits("POLICY", 6, 4, "RW", 0,
                 "allocation policy, policy_e, 6 and 7 are refused (cfg.policy)"),
            bits("INIT_LEVEL", 11, 8, "RWL", 0,
                 "level set on every core by the first enable"),
        ], "control"),
        Register("STATUS", 0x000C, [
            bits("LOOP_STARTED", 0, 0, "RO", 0,
                 "1 from the first write that sets LOOP_EN until reset"),
            bits("INIT_DONE", 1, 1, "RO", 0,
                 "sequencer initialization done (opstate.init_done)"),
            bits("OP_TABLE_OK", 2, 2, "RO", 0,
                 "every op-point level written since reset and the table monotonic"),
        ], "loop status"),
        Register("TABLE_CTRL", 0x0010, [
            bits("SWAP", 0, 0, "WO", 0,
                 "1 requests a bank swap at the next window close"),
            bits("SWAP_PENDING", 8, 8, "RO", 0,
                 "swap requested and not yet applied"),
            bits("ACTIVE_BANK", 9, 9, "RO", 0,
                 "bank in use by the estimator and allocator"),
        ], "estimation table bank control"),
        Register("WINDOW_COUNT", 0x0014, [
            bits("COUNT", 31, 0, "RO", 0, "window closes since reset, wraps"),
        ], "window counter"),
        Register("PERIOD_COUNT", 0x0018, [
            bits("COUNT", 31, 0, "RO", 0,
                 "control periods since reset, wraps"),
        ], "control period counter"),
        Register("PKG_POWER", 0x001C, [
            bits("POWER", 29, 0, "RO", 0, "committed package power, 2^-16 W"),
        ], "package power"),
        Register("PKG_GRANT", 0x0020, [
            bits("GRANT", 29, 0, "RO", 0,
                 "package grant of the capping loop, 2^-16 W"),
        ], "package grant"),
    ]))

    # Interrupts and status
    irq_bits = [
        ("TRIP", 0, "RO", "a TRIP bit is set"),
        ("CRITICAL", 1, "W1C",
         "critical temperature seen (status.critical_set), loaded from crit_shutdown "
         "by a reset of the block alone"),
        ("EXT_HOT", 2, "W1C", "external hot seen (status.ext_hot_set)"),
        ("PKG_FLOORED", 3, "W1C", "package scope floored (budget.pkg_floored)"),
        ("RAIL_FLOORED", 4, "RO", "a RAIL_FLOORED bit is set"),
        ("THERM_FLOORED", 5, "RO", "a THERM_FLOORED bit is set"),
        ("VREG_TIMEOUT", 6, "RO", "a VREG_FAULT.TIMEOUT bit is set"),
        ("VREG_STRAY", 7, "RO", "a VREG_FAULT.STRAY bit is set"),
        ("CLK_TIMEOUT", 8, "RO", "a CLK_TIMEOUT bit is set"),
        ("CLK_STRAY", 9, "RO", "a CLK_STRAY bit is set"),
        ("RM_OVERFLOW", 10, "RO", "an RM_OVERFLOW bit is set"),
        ("DROOP", 11, "RO", "a DROOP_STATUS bit is set"),
        ("IDLE_FAULT", 12, "RO", "an IDLE_FAULT bit is set"),
        ("LOOP_REFUSED", 13, "W1C", "a write setting LOOP_EN was refused, OP_TABLE_OK was 0"),
    ]
    groups.append(("Interrupts and status", "", [
        Register("IRQ_STATUS", 0x0040, [
            bits(name, bit, bit, access, 0, meaning) for name, bit, access, meaning in irq_bits
        ], "interrupt status"),
        Register("IRQ_ENABLE", 0x0044, [
            bits(name, bit, bit, "RW", 0, f"enable of IRQ_STATUS.{name}")
            for name, bit, _, _ in irq_bits
        ], "interrupt enable"),
        Register("RAIL_FLOORED", 0x0048, [
            bits("RAIL", 7, 0, "W1C", 0,
                 "bit r: rail r floored (budget.rail_floored)",
                 elements="NUM_RAILS"),
        ], "rail floored status"),
        Register("VREG_FAULT", 0x004C, [
            bits("TIMEOUT", 7, 0, "W1C", 0,
                 "bit r: regulator timeout of rail r",
                 elements="NUM_RAILS", fault_clear=True),
            bits("STRAY", 15, 8, "W1C", 0,
                 "bit r: stray regulator acknowledge of rail r",
                 elements="NUM_RAILS", fault_clear=True),
        ], "regulator faults"),
        Register("TRIP", 0x0050, [
            bits("CORE", 31, 0, "W1C", 0,
                 "bit i: core 32w + i tripped (status.trip_set)",
                 elements="NUM_CORES"),
        ], "thermal trip status", count=("NUM_CORES", 32), index="w"),
        Register("THERM_FLOORED", 0x0058, [
            bits("CORE", 31, 0, "W1C", 0,
                 "bit i: core 32w + i thermal scope floored",
                 elements="NUM_CORES"),
        ], "thermal floored status", count=("NUM_CORES", 32), index="w"),
        Register("CLK_TIMEOUT", 0x0060, [
            bits("CORE", 31, 0, "W1C", 0,
                 "bit i: clock-generator timeout of core 32w + i",
                 elements="NUM_CORES", fault_clear=True),
        ], "clock-generator timeouts", count=("NUM_CORES", 32), index="w"),
        Register("CLK_STRAY", 0x0068, [
            bits("CORE", 31, 0, "W1C", 0,
                 "bit i: stray clock-generator acknowledge of core 32w + i",
                 elements="NUM_CORES", fault_clear=True),
        ], "stray clock-generator acknowledges", count=("NUM_CORES", 32), index="w"),
        Register("RM_OVERFLOW", 0x0070, [
            bits("RAIL", 7, 0, "W1C", 0,
                 "bit r: a rail model step of rail r saturated (status.rm_overflow_set)",
                 elements="NUM_RAILS"),
        ], "rail model overflow"),
        Register("DROOP_STATUS", 0x0078, [
            bits("CORE", 31, 0, "W1C", 0,
                 "bit i: clock stretch of core 32w + i rose (status.droop_set)",
                 elements="NUM_CORES"),
        ], "droop events", count=("NUM_CORES", 32), index="w"),
        Register("IDLE_FAULT", 0x0090, [
            bits("CORE", 31, 0, "W1C", 0,
                 "bit i: idle handshake timeout of core 32w + i (status.idle_fault)",
                 elements="NUM_CORES", fault_clear=True),
        ], "idle handshake faults", count=("NUM_CORES", 32), index="w"),
    ]))

    # Thermal manager
    groups.append(("Thermal manager", "", [
        Register("THERM_FILTER", 0x0080, [
            bits("SHIFT", 2, 0, "RW", 2, "filter shift k (cfg.filt_shift)"),
        ], "temperature filter"),
        Register("THERM_TRIP", 0x0084, [
            bits("LIMIT", 9, 0, "RW", 0x3FF,
                 "trip limit, temperature code (cfg.trip_limit)"),
            bits("LEVEL", 19, 16, "RW", 0,
                 "cap of a tripped core (cfg.trip_level)"),
        ], "trip"),
        Register("THERM_CRIT", 0x0088, [
            bits("LIMIT", 9, 0, "RW", 0x3FF,
                 "critical limit, temperature code (cfg.crit_limit)"),
        ], "critical limit"),
        Register("THERM_HOT", 0x008C, [
            bits("LEVEL", 3, 0, "RW", 0,
                 "cap while external hot is active (cfg.hot_level)"),
            bits("HOLD", 31, 16, "RW", 0,
                 "external hot hold, cycles (cfg.hot_hold)"),
        ], "external hot"),
    ]))

    # Capping loop
    gain_fields = [
        bits("KP", 15, 0, "RW", 0, "proportional gain, UQ8.8"),
        bits("KI", 31, 16, "RW", 0, "integral gain, UQ8.8"),
    ]
    groups.append(("Capping loop", "", [
        Register("CAP_PKG_LIMIT", 0x00A0, [
            bits("LIMIT", 29, 0, "RW", 0x3FFFFFFF,
                 "package power limit, 2^-16 W (cfg.pkg_limit)"),
        ], "package limit"),
        Register("CAP_THERM_LIMIT", 0x00A4, [
            bits("LIMIT", 9, 0, "RW", 0x3FF,
                 "thermal control limit, temperature code (cfg.therm_limit)"),
        ], "thermal control limit"),
        Register("CAP_PKG_GAIN", 0x00A8, list(gain_fields),
                 "package controller gains (cfg.kp_pkg, cfg.ki_pkg)"),
        Register("CAP_RAIL_GAIN", 0x00AC, list(gain_fields),
                 "rail controller gains (cfg.kp_rail, cfg.ki_rail)"),
        Register("CAP_THERM_GAIN", 0x00B0, list(gain_fields),
                 "thermal controller gains (cfg.kp_therm, cfg.ki_therm)"),
        Register("CAP_PKG_MAX", 0x00B4, [
            bits("MAX", 29, 0, "RW", 0x3FFFFFFF,
                 "package output maximum, 2^-16 W (cfg.pkg_max)"),
        ], "package output maximum"),
        Register("CAP_RAIL_MAX", 0x00B8, [
            bits("MAX", 29, 0, "RW", 0x3FFFFFFF,
                 "rail output maximum, 2^-16 W (cfg.rail_max)"),
        ], "rail output maximum"),
        Register("CAP_CORE_MAX", 0x00BC, [
            bits("MAX", 23, 0, "RW", 0xFFFFFF,
                 "core output maximum, 2^-16 W (cfg.core_max)"),
        ], "core output maximum"),
        Register("CAP_RAIL_LIMIT", 0x00C0, [
            bits("LIMIT", 26, 0, "RW", 0x7FFFFFF,
                 "rail current limit, 2^-16 A (cfg.rail_limit)"),
        ], "rail current limit", count=("NUM_RAILS", 1), index="r"),
        Register("CAP_PKG_TRIM", 0x01D8, [
            bits("TRIM", 29, 0, "RO", 0,
                 "hybrid set-point trim in force, 2^-16 W (budget.pkg_trim)"),
        ], "package set-point trim"),
        Register("CAP_PKG_DELTA", 0x01DC, [
            bits("DELTA", 31, 0, "RO", 0,
                 "package predictor term of the last capping result, 2^-16 W, "
                 "signed 31 bits sign-extended (budget.pkg_used_delta)"),
        ], "package predictor term in use"),
        Register("CAP_RAIL_DELTA", 0x01E0, [
            bits("DELTA", 31, 0, "RO", 0,
                 "rail predictor term of the last capping result, 2^-16 A, "
                 "signed 28 bits sign-extended (budget.rail_used_delta)"),
        ], "rail predictor term in use", count=("NUM_RAILS", 1), index="r"),
    ]))

    # Allocator
    groups.append(("Budget allocator", "", [
        Register("ALLOC_WAKE_ACTIVITY", 0x00E0, [
            bits("ACTIVITY", 23, 0, "RW", 0,
                 "activity term of a gated or idle core (cfg.wake_activity)"),
        ], "wake activity"),
        Register("ALLOC_MIN_ACTIVITY", 0x00E4, [
            bits("ACTIVITY", 23, 0, "RW", 0,
                 "activity below which a core counts as idle (cfg.min_activity)"),
        ], "minimum activity"),
    ]))

    # Sequencer
    limit_fields = []
    for core in range(4):
        limit_fields.append(bits(f"FLOOR{core}", 8 * core + 3, 8 * core,
                                 "RW", 0,
                                 f"software floor of core 4w + {core}"))
        limit_fields.append(bits(f"CEIL{core}", 8 * core + 7, 8 * core + 4,
                                 "RW", 15,
                                 f"software ceiling of core 4w + {core}"))
    groups.append(("Operating-point sequencer", "", [
        Register("SEQ_SLEW", 0x0100, [
            bits("STEP", 11, 0, "RW", 0x100,
                 "rail codes per cycle, UQ4.8 (cfg.slew_step)"),
        ], "slew rate"),
        Register("SEQ_SETTLE", 0x0104, [
            bits("CYCLES", 15, 0, "RW", 0x0040,
                 "settle time after a slew (cfg.settle)"),
        ], "settle time"),
        Register("SEQ_VREG_TIMEOUT", 0x0108, [
            bits("CYCLES", 15, 0, "RW", 0x1000,
                 "regulator handshake timeout (cfg.vreg_timeout)"),
        ], "regulator timeout"),
        Register("SEQ_CLK_TIMEOUT", 0x010C, [
            bits("CYCLES", 15, 0, "RW", 0x1000,
                 "clock-generator handshake timeout (cfg.clk_timeout)"),
        ], "clock-generator timeout"),
        Register("SEQ_SW_LIMIT", 0x0140, limit_fields,
                 "software floor and ceiling (cfg.sw_floor, cfg.sw_ceiling)",
                 count=("NUM_CORES", 4), index="w"),
        Register("OP_POINT", 0x0180, [
            bits("CLK_CODE", 7, 0, "RWL", 0,
                 "clock-generator code of level l (cfg.op_clk_code)"),
            bits("VMIN", 15, 8, "RWL", 0,
                 "minimum regulator code of level l (cfg.op_vmin)"),
        ], "op-point table", count=("NUM_LEVELS", 1), index="l"),
    ]))

    # Estimation tables
    groups.append(("Estimation tables", "", [
        Register("EST_COEF", 0x0200, [
            bits("COEF", 15, 0, "RW", 0,
                 "event coefficient, UQ0.16 (cfg.coef)"),
        ], "event coefficients", count=("NUM_EVENTS", 1), index="e", table=True),
        Register("EST_FREQ", 0x0240, [
            bits("FREQ", 15, 0, "RW", 0,
                 "level frequency, UQ4.12 (cfg.level_freq)"),
        ], "per-level frequency", count=("NUM_LEVELS", 1), index="l", table=True),
        Register("EST_RET_FRAC", 0x0280, [
            bits("FRAC", 7, 0, "RW", 0,
                 "retention fraction of leakage, 1/256 (cfg.ret_frac)"),
        ], "retention fraction", table=True),
        Register("EST_LEAK", 0x0300, [
            bits("LEAK", 15, 0, "RW", 0,
                 "leakage grid entry 9 vi + ti, 2^-12 W (cfg.leak_grid)"),
        ], "leakage grid", count=("LEAK_ENTRIES", 1), index="i", table=True),
    ]))

    # Rail model
    rail_terms = ["A11", "A12", "A21", "A22", "B1", "B2", "C1", "C2", "D1", "D2"]
    rail_model = [
        Register(f"RM_{term}", 0x0800 + 4 * number, [
            bits("COEF", 31, 0, "RW", 0,
                 f"shadow coefficient {term}, signed Q11.20 (cfg.rm_coef)"),
        ], f"rail model coefficient {term}", count=("NUM_RAILS", 1), stride=0x40, index="r")
        for number, term in enumerate(rail_terms)
    ]
    rail_model += [
        Register("RM_HORIZON", 0x0A00, [
            bits("STEPS", 7, 0, "RW", 0,
                 "droop prediction horizon, 8-cycle steps (cfg.rm_horizon)"),
        ], "rail model horizon"),
        Register("RM_CTRL", 0x0A04, [
            bits("ENABLE", 0, 0, "RW", 0, "rail model enable (cfg.rm_enable)"),
            bits("APPLY", 1, 1, "WO", 0,
                 "1 copies every shadow coefficient at the next frame start (cfg.rm_apply)"),
            bits("APPLY_PENDING", 8, 8, "RO", 0,
                 "apply requested and not yet taken (rail.apply_pending)"),
        ], "rail model control"),
    ]
    groups.append(("Rail model", "", rail_model))

    # Droop response
    def droop_levels(what):
        return [
            bits("THRESHOLD", 3, 0, "RW", 15,
                 f"droop code at or above which {what} is raised"),
            bits("RELEASE", 11, 8, "RW", 15,
                 f"droop code below which {what} may be released"),
        ]

    groups.append(("Droop response", "", [
        Register("DROOP_STRETCH", 0x0A40, droop_levels("clock stretch"),
                 "stretch threshold (cfg.stretch_threshold, cfg.stretch_release)"),
        Register("DROOP_THROTTLE", 0x0A44, droop_levels("issue throttle"),
                 "throttle threshold (cfg.throttle_threshold, cfg.throttle_release)"),
        Register("DROOP_PERSIST", 0x0A48, [
            bits("CYCLES", 15, 0, "RW", 0xFFFF,
                 "stretch cycles per escalation step (cfg.droop_persist)"),
        ], "droop persistence"),
        Register("DROOP_RELEASE", 0x0A4C, [
            bits("CYCLES", 15, 0, "RW", 0xFFFF,
                 "quiet cycles per release step (cfg.droop_release)"),
        ], "droop release time"),
    ]))

    # Ramp limiter
    groups.append(("Ramp limiter", "", [
        Register("RAMP_CONCURRENT", 0x0A80, [
            bits("MAX", 3, 0, "RW", 1,
                 "ramps at once per rail, 0 counts as 1 (cfg.ramp_concurrent)"),
        ], "concurrent ramps"),
        Register("RAMP_BUCKET", 0x0A84, [
            bits("SIZE", 26, 0, "RW", 0x7FFFFFF,
                 "token bucket size, 2^-16 A (cfg.ramp_bucket)"),
        ], "bucket size"),
        Register("RAMP_REFILL", 0x0A88, [
            bits("RATE", 23, 0, "RW", 1,
                 "refill per cycle, 2^-16 A (cfg.ramp_refill)"),
        ], "refill rate"),
        Register("RAMP_TIME", 0x0A8C, [
            bits("CYCLES", 15, 0, "RW", 0xFFFF,
                 "slot hold time of a grant, 0 holds none (cfg.ramp_time)"),
        ], "ramp time"),
        Register("RAMP_AGE", 0x0A90, [
            bits("CYCLES", 15, 0, "RW", 128,
                 "wait after which a request is aged (cfg.ramp_age)"),
        ], "ramp request age"),
        Register("RAMP_STEP", 0x0AC0, [
            bits("CURRENT", 23, 0, "RW", IndexReset(0x0FFFFF, 0x100000),
                 "worst-case current step to level l, 2^-16 A (cfg.ramp_step)"),
        ], "worst-case current table", count=("NUM_LEVELS", 1), index="l"),
    ]))

    # Idle states
    groups.append(("Idle states", "", [
        Register("IDLE_TIMEOUT", 0x0B00, [
            bits("CYCLES", 15, 0, "RW", 0x1000,
                 "acknowledge timeout of every idle handshake (cfg.idle_timeout)"),
        ], "idle handshake timeout"),
        Register("IDLE_WAKE", 0x0B04, [
            bits("LEVEL", 3, 0, "RW", 0, "wake level (cfg.wake_level)"),
        ], "wake level"),
    ]))

    # Telemetry control
    groups.append(("Telemetry", "", [
        Register("TEL_CTRL", 0x6000, [
            bits("SNAPSHOT", 0, 0, "WO", 0,
                 "1 copies every counter into the snapshot (cfg.tel_snapshot)"),
        ], "telemetry control"),
        Register("TEL_SCALE", 0x6004, [
            bits("SCALE", 31, 0, "RW", 0x01000000,
                 "energy per power code and window, UQ16.16 (cfg.tel_scale)"),
        ], "energy scale"),
    ]))

    # Observation, per core and per rail
    core_obs = [
        ("CORE_POWER", 0x00, [bits("POWER", 23, 0, "RO", 0,
                                   "power, 2^-16 W (est.power)")]),
        ("CORE_CURRENT", 0x04, [bits("CURRENT", 23, 0, "RO", 0,
                                     "current, 2^-16 A (est.current)")]),
        ("CORE_ACTIVITY", 0x08, [bits("ACTIVITY", 23, 0, "RO", 0,
                                      "activity term, 2^-16 W at Vref (est.activity)")]),
        ("CORE_LEAKAGE", 0x0C, [bits("LEAKAGE", 23, 0, "RO", 0,
                                     "leakage, 2^-16 W (est.leakage)")]),
        ("CORE_TEMP", 0x10, [
            bits("TEMP", 9, 0, "RO", 0, "filtered temperature (temp.temp)"),
            bits("TRIP", 16, 16, "RO", 0, "trip state (temp.trip)"),
        ]),
        ("CORE_LEVEL", 0x14, [
            bits("LEVEL", 3, 0, "RO", 0, "level in force (opstate.level)"),
            bits("CEILING", 7, 4, "RO", 0,
                 "frequency ceiling (opstate.ceiling)"),
            bits("COMMITTED", 11, 8, "RO", 0,
                 "committed target (opstate.committed)"),
            bits("TARGET", 15, 12, "RO", 0, "allocated target (target.level)"),
            bits("REASON", 18, 16, "RO", 0,
                 "binding limit, limit_e (target.reason)"),
            bits("EST_LEVEL", 23, 20, "RO", 0,
                 "level of the committed window (est.level)"),
            bits("GATED", 24, 24, "RO", 0,
                 "gated in the committed window (est.gated)"),
            bits("FAULT", 28, 28, "RO", 0,
                 "clock channel faulted (opstate.core_fault)"),
        ]),
        ("CORE_BUDGET", 0x18, [bits("BUDGET", 23, 0, "RO", 0,
                                    "allocated budget, 2^-16 W (target.budget)")]),
        ("CORE_THERM_BUDGET", 0x1C, [bits("BUDGET", 23, 0, "RO", 0,
                                          "thermal budget, 2^-16 W (budget.thermal_budget)")]),
    ]
    rail_obs = [
        ("RAIL_POWER", 0x00, [bits("POWER", 26, 0, "RO", 0,
                                   "power, 2^-16 W (est.rail_power)")]),
        ("RAIL_CURRENT", 0x04, [bits("CURRENT", 26, 0, "RO", 0,
                                     "current, 2^-16 A (est.rail_current)")]),
        ("RAIL_VAVG", 0x08, [bits("VAVG", 15, 0, "RO", 0,
                                  "window-average voltage, 25 uV (est.rail_vavg)")]),
        ("RAIL_SCALE", 0x0C, [bits("SCALE", 15, 0, "RO", 0,
                                   "(V/Vref)^2, UQ2.14 (est.rail_scale)")]),
        ("RAIL_VFORCE", 0x10, [bits("VFORCE", 15, 0, "RO", 0,
                                    "voltage in force, 25 uV (opstate.vforce)")]),
        ("RAIL_VCODE", 0x14, [
            bits("SETPOINT", 7, 0, "RO", 0,
                 "regulator set point (opstate.setpoint)"),
            bits("VFLOOR", 15, 8, "RO", 0, "voltage floor (opstate.vfloor)"),
            bits("FAULT", 16, 16, "RO", 0,
                 "regulator channel faulted (opstate.rail_fault)"),
        ]),
        ("RAIL_BUDGET", 0x18, [bits("BUDGET", 29, 0, "RO", 0,
                                    "rail budget, 2^-16 W (budget.rail_budget)")]),
        ("RAIL_RECIP", 0x1C, [bits("RECIP", 22, 0, "RO", 0,
                                   "reciprocal voltage, UQ3.20 (est.rail_recip)")]),
    ]
    groups.append(("Per-core observation", "core", [
        Register(name, 0x4000 + offset, fields, name.lower().replace("_", " "),
                 count=("NUM_CORES", 1), stride=0x20, index="c", slow=True)
        for name, offset, fields in core_obs
    ]))
    groups.append(("Per-rail observation", "rail", [
        Register(name, 0x5000 + offset, fields, name.lower().replace("_", " "),
                 count=("NUM_RAILS", 1), stride=0x20, index="r", slow=True)
        for name, offset, fields in rail_obs
    ]))

    # Observation of the droop, idle, rail model and ramp units
    unit_core_obs = [
        ("CORE_DROOP", 0x00, [
            bits("CAP", 3, 0, "RO", 15, "droop cap (droop_cap.cap)"),
            bits("STRETCH", 4, 4, "RO", 0, "clock stretch (droop.stretch)"),
            bits("THROTTLE", 5, 5, "RO", 0, "issue throttle (droop.throttle)"),
            bits("HOLD", 6, 6, "RO", 0, "voltage decrease held (droop.hold)"),
            bits("ACTIVE", 7, 7, "RO", 0, "droop response active (droop.active)"),
            bits("ESCALATIONS", 15, 8, "RO", 0,
                 "escalation steps, saturating (droop.escalations)"),
        ]),
        ("CORE_IDLE", 0x04, [
            bits("STATE", 1, 0, "RO", 0,
                 "idle state: 0 active, 1 clock gated, 2 power gated, "
                 "3 in transition (idle.state)"),
            bits("POWERED", 4, 4, "RO", 0, "switch on and power good (idle.powered)"),
            bits("WAKING", 5, 5, "RO", 0,
                 "wake sequence or wake-level cap (idle.waking)"),
            bits("FAULT", 8, 8, "RO", 0, "idle handshake fault (status.idle_fault)"),
            bits("RAMP_HOLD", 12, 12, "RO", 0,
                 "a ramp request of the core waits (ramp.hold)"),
            bits("CAP", 19, 16, "RO", 0, "idle cap (idle_cap.cap)"),
        ]),
    ]
    unit_rail_obs = [
        ("RAIL_VMODEL", 0x00, [bits("VOLTAGE", 15, 0, "RO", 0,
                                    "modelled voltage, 25 uV (rail.voltage)")]),
        ("RAIL_VDROOP", 0x04, [bits("DROOP", 31, 0, "RO", 0,
                                    "predicted droop, 25 uV, signed 17 bits "
                                    "sign-extended (rail.droop)")]),
        ("RAIL_MARGIN", 0x08, [bits("MARGIN", 31, 0, "RO", 0,
                                    "predicted margin, 25 uV, signed 17 bits "
                                    "sign-extended (rail.margin)")]),
        ("RAMP_STATE", 0x0C, [
            bits("WAITING", 4, 0, "RO", 0, "requests waiting (ramp.waiting)"),
            bits("ACTIVE", 11, 8, "RO", 0, "slots in use (ramp.active)"),
            bits("LONGEST", 31, 16, "RO", 0,
                 "longest wait since reset, cycles (ramp.longest_wait)"),
        ]),
        ("RAMP_TOKENS", 0x10, [bits("TOKENS", 26, 0, "RO", 0,
                                    "token bucket, 2^-16 A (ramp.tokens)")]),
    ]
    groups.append(("Per-core unit observation", "core", [
        Register(name, 0x4800 + offset, fields, name.lower().replace("_", " "),
                 count=("NUM_CORES", 1), stride=0x20, index="c", slow=True)
        for name, offset, fields in unit_core_obs
    ]))
    groups.append(("Per-rail unit observation", "rail", [
        Register(name, 0x5100 + offset, fields, name.lower().replace("_", " "),
                 count=("NUM_RAILS", 1), stride=0x20, index="r", slow=True)
        for name, offset, fields in unit_rail_obs
    ]))

    # Telemetry snapshot, read through the telemetry unit
    counters = [
        Register(f"TEL_PKG_ENERGY_{half}", 0x6010 + shift, [
            bits("ENERGY", 31, 0, "RO", 0,
                 f"package energy bits [{31 + 8 * shift}:{8 * shift}], 2^-16 W x cycle"),
        ], "package energy snapshot", tel=True)
        for half, shift in [("LO", 0), ("HI", 4)]
    ]
    for name, base, count, what in [
        ("TEL_CORE_ENERGY", 0x6100, ("NUM_CORES", 1), "core"),
        ("TEL_RAIL_ENERGY", 0x6300, ("NUM_RAILS", 1), "rail"),
    ]:
        index = what[0]
        for half, shift in [("LO", 0), ("HI", 4)]:
            counters.append(Register(f"{name}_{half}", base + shift, [
                bits("ENERGY", 31, 0, "RO", 0,
                     f"{what} energy bits [{31 + 8 * shift}:{8 * shift}], 2^-16 W x cycle"),
            ], f"{what} energy snapshot", count=count, stride=8, index=index, tel=True))
    residency = [("TEL_RES_ACTIVE", 0x6800, "active"),
                 ("TEL_RES_CGATED", 0x6808, "clock-gated"),
                 ("TEL_RES_PGATED", 0x6810, "power-gated")]
    throttles = [("TEL_THR_PKG", 0x7000, "package limit"),
                 ("TEL_THR_RAIL", 0x7008, "rail limit"),
                 ("TEL_THR_THERM", 0x7010, "thermal limit"),
                 ("TEL_THR_DROOP", 0x7018, "droop response active"),
                 ("TEL_THR_HOT", 0x7020, "trip, external hot or critical"),
                 ("TEL_THR_RAMP", 0x7028, "ramp request waiting")]
    for group_list, stride, kind in [(residency, 0x20, "cycles"),
                                     (throttles, 0x40, "cycles throttled by")]:
        for name, base, what in group_list:
            counters.append(Register(f"{name}_LO", base, [
                bits("CYCLES", 31, 0, "RO", 0, f"{kind} {what}, bits [31:0]"),
            ], f"{what} cycle snapshot", count=("NUM_CORES", 1), stride=stride,
                index="c", tel=True))
            counters.append(Register(f"{name}_HI", base + 4, [
                bits("CYCLES", 15, 0, "RO", 0, f"{kind} {what}, bits [47:32]"),
            ], f"{what} cycle snapshot", count=("NUM_CORES", 1), stride=stride,
                index="c", tel=True))
    groups.append(("Telemetry counters", "tel", counters))

    # Allocation policies
    groups.append(("Allocation policies", "", [
        Register("POL_COUNT", 0x0B40, [
            bits("COUNT", 5, 0, "RW", 1,
                 "cores moved per period, power and gradient policies (cfg.pol_count)"),
        ], "policy move count"),
        Register("POL_HYBRID", 0x0B44, [
            bits("GAIN", 15, 0, "RW", 0,
                 "set-point trim per rail code of shortfall, UQ8.8 (cfg.pol_gain)"),
            bits("GUARD", 31, 16, "RW", 0,
                 "rail margin to keep, signed rail codes (cfg.pol_guard)"),
        ], "hybrid set-point trim"),
        Register("POL_CLASS", 0x0B80, [
            bits(f"CLASS{core}", 4 * core + 3, 4 * core, "RW", 0,
                 f"priority class of core 8w + {core} (cfg.pol_class)")
            for core in range(8)
        ], "priority classes", count=("NUM_CORES", 8), index="w"),
    ]))
    return groups


def all_registers(groups):
    return [reg for _, _, regs in groups for reg in regs]


def check_layout(groups):
    """Fail on overlapping words or fields, in the large build."""
    used = {}
    for reg in all_registers(groups):
        taken = 0
        for fld in reg.fields:
            if taken & fld.mask:
                raise SystemExit(f"{reg.name}.{fld.name} overlaps another field")
            taken |= fld.mask
        for index in range(reg.max_entries()):
            address = reg.address(index)
            if address % 4 or address > 0xFFFC:
                raise SystemExit(f"{reg.name}[{index}] has a bad address")
            if address in used:
                raise SystemExit(f"{reg.name}[{index}] overlaps {used[address]}")
            used[address] = reg.name


# Per-build expectation tables

FLAG_WRITABLE = 1 << 0
FLAG_SLOW = 1 << 1
FLAG_TABLE = 1 << 2
FLAG_FAULT = 1 << 3
FLAG_LOCKED = 1 << 4
FLAG_TEL = 1 << 5


def element_mask(fld, word, build):
    """Bits of a per-element field that exist in this word of this build."""
    if not fld.elements:
        return fld.mask
    present = build[fld.elements] - word * fld.width
    present = max(0, min(present, fld.width))
    return ((1 << present) - 1) << fld.lsb


def word_entries(groups, build):
    rows = []
    for reg in all_registers(groups):
        for index in range(reg.entries(build)):
            reset = rw = lock = w1c = wo = 0
            flags = 0
            for fld in reg.fields:
                mask = element_mask(fld, index, build)
                reset |= (fld.reset_value(build, index) << fld.lsb) & mask
                if fld.access in ("RW", "RWL"):
                    rw |= mask
                if fld.access == "RWL":
                    lock |= mask
                    flags |= FLAG_LOCKED
                if fld.access == "W1C":
                    w1c |= mask
                    if fld.fault_clear:
                        flags |= FLAG_FAULT
                if fld.access == "WO":
                    wo |= mask
            if reg.writable():
                flags |= FLAG_WRITABLE
            if reg.slow or reg.tel:
                flags |= FLAG_SLOW
            if reg.tel:
                flags |= FLAG_TEL
            if reg.table:
                flags |= FLAG_TABLE
            rows.append((reg.address(index), reset, rw, lock, w1c, wo, flags))
    rows.sort()
    return rows


def write_expect(groups, directory):
    directory.mkdir(parents=True, exist_ok=True)
    for name, build in BUILDS.items():
        rows = word_entries(groups, build)
        path = directory / f"regs_{name}.hex"
        lines = [f"{len(rows):08x}" + "0" * 48]
        lines += ["".join(f"{value:08x}" for value in row) for row in rows]
        path.write_text("\n".join(lines) + "\n")
        print(f"wrote {path} ({len(rows)} registers)")


# C header

def c_text(groups):
    lines = [
        f"/* Generated by {SCRIPT_NAME} from the register description. Do not edit. */",
        "",
        "#ifndef MSK_PMU_REGS_H",
        "#define MSK_PMU_REGS_H",
        "",
        "/* Build parameters, large build unless MSK_PMU_SMALL_BUILD is defined */",
        "#ifdef MSK_PMU_SMALL_BUILD",
    ]
    for key, value in BUILDS["small"].items():
        lines.append(f"#define MSK_PMU_{key} {value}u")
    lines.append("#else")
    for key, value in BUILDS["large"].items():
        lines.append(f"#define MSK_PMU_{key} {value}u")
    lines.append("#endif")
    for key, value in CONSTANTS.items():
        lines.append(f"#define MSK_PMU_{key} {value}u")
    lines += [
        f"#define MSK_PMU_OBS_WAIT_STATES {OBS_WAIT_STATES}u",
        f"#define MSK_PMU_TEL_WAIT_STATES_MAX {TEL_WAIT_STATES_MAX}u",
        "",
    ]
    for title, _, regs in groups:
        lines.append(f"/* {title} */")
        for reg in regs:
            prefix = f"MSK_{reg.name}"
            lines.append(f"/* {reg.summary} */")
            if reg.count is None:
                lines.append(f"#define {prefix}_OFFSET 0x{reg.offset:04X}u")
                lines.append(f"#define {prefix}_RESET {c_reset(reg)}")
            else:
                count = reg.count
                if isinstance(count, int):
                    count_text = f"{count}u"
                else:
                    name, divisor = count
                    if divisor == 1:
                        count_text = f"MSK_PMU_{name}"
                    else:
                        count_text = f"((MSK_PMU_{name} + {divisor - 1}u) / {divisor}u)"
                lines.append(f"#define {prefix}_OFFSET(n) "
                             f"(0x{reg.offset:04X}u + 0x{reg.stride:X}u * (n))")
                lines.append(f"#define {prefix}_STRIDE 0x{reg.stride:X}u")
                lines.append(f"#define {prefix}_COUNT {count_text}")
                word = reset_word(reg, BUILDS["large"], 0)
                rising = [fld for fld in reg.fields if isinstance(fld.reset, IndexReset)]
                if rising:
                    step = sum(fld.reset.step << fld.lsb for fld in rising)
                    lines.append(f"#define {prefix}_RESET(n) (0x{word:08X}u + 0x{step:08X}u * (n))")
                else:
                    lines.append(f"#define {prefix}_RESET 0x{word:08X}u")
            for fld in reg.fields:
                lines.append(f"#define {prefix}_{fld.name}_SHIFT {fld.lsb}u")
                lines.append(f"#define {prefix}_{fld.name}_MASK 0x{fld.mask:08X}u")
        lines.append("")
    lines += [
        "/* Values */",
        "#define MSK_POLICY_EQUAL 0u",
        "#define MSK_POLICY_PRIORITY 1u",
        "#define MSK_POLICY_POWER 2u",
        "#define MSK_POLICY_GRADIENT 3u",
        "#define MSK_POLICY_DEMAND 4u",
        "#define MSK_POLICY_HYBRID 5u",
        "#define MSK_LIMIT_NONE 0u",
        "#define MSK_LIMIT_PACKAGE 1u",
        "#define MSK_LIMIT_RAIL 2u",
        "#define MSK_LIMIT_THERMAL 3u",
        "#define MSK_LIMIT_FLOOR 4u",
        "#define MSK_IDLE_STATE_ACTIVE 0u",
        "#define MSK_IDLE_STATE_CLOCK_GATED 1u",
        "#define MSK_IDLE_STATE_POWER_GATED 2u",
        "#define MSK_IDLE_STATE_TRANSITION 3u",
        "",
        "#endif /* MSK_PMU_REGS_H */",
    ]
    return "\n".join(lines) + "\n"


def c_reset(reg):
    """Reset word, as an expression of the build macros where it depends on them."""
    constant = 0
    terms = []
    for fld in reg.fields:
        if callable(fld.reset):
            key = next(name for name in BUILDS["large"]
                       if all(fld.reset(build) == build[name]
                              for build in BUILDS.values()))
            terms.append(f"(MSK_PMU_{key} << {fld.lsb})")
        else:
            constant |= fld.reset << fld.lsb
    if not terms:
        return f"0x{constant:08X}u"
    return "(" + " | ".join([f"0x{constant:08X}u"] + terms) + ")"


def reset_word(reg, build, index=0):
    value = 0
    for fld in reg.fields:
        value |= (fld.reset_value(build, index) << fld.lsb) & element_mask(fld, index, build)
    return value


# SystemVerilog package

def sv_text(groups):
    lines = [
        f"// Generated by {SCRIPT_NAME} from the register description, do not edit",
        "",
        "",
        "// Not every constant is used by every unit",
        "// verilator lint_off UNUSEDPARAM",
        "package msk_regmap_pkg;",
        "",
        "  localparam int unsigned REG_ADDR_W = 16;",
        f"  localparam int unsigned OBS_WAIT_STATES = {OBS_WAIT_STATES};",
        f"  localparam int unsigned TEL_WAIT_STATES_MAX = {TEL_WAIT_STATES_MAX};",
        f"  localparam logic [15:0] ID_MAGIC = 16'h{ID_MAGIC:04X};",
        f"  localparam logic [15:0] ID_VERSION = 16'h{ID_VERSION:04X};",
    ]
    for title, kind, regs in groups:
        lines += ["", f"  // {title}"]
        for reg in regs:
            lines.append(f"  localparam logic [15:0] ADDR_{reg.name} = 16'h{reg.offset:04X};")
            if reg.count is not None:
                lines.append(f"  localparam int unsigned STRIDE_{reg.name} = {reg.stride};")
            if kind not in ("core", "rail", "tel"):
                word = reset_word(reg, BUILDS["large"])
                lines.append(f"  localparam logic [31:0] RESET_{reg.name} = 32'h{word:08X};")
                rising = [fld for fld in reg.fields if isinstance(fld.reset, IndexReset)]
                if rising:
                    step = sum(fld.reset.step << fld.lsb for fld in rising)
                    lines.append(f"  localparam logic [31:0] RESET_STEP_{reg.name} = 32'h{step:08X};")
    lines += ["", "endpackage", "", "// verilator lint_on UNUSEDPARAM"]
    return "\n".join(lines) + "\n"


# reST tables

ACCESS_TEXT = {"RW": "RW", "RO": "RO", "RWL": "RWL", "W1C": "W1C", "WO": "WO"}


def offset_text(reg):
    if reg.count is None:
        return f"0x{reg.offset:04X}"
    return f"0x{reg.offset:04X} + 0x{reg.stride:X} {reg.index}"


def name_text(reg):
    if reg.count is None:
        return reg.name
    return f"{reg.name}[{reg.index}]"


def reset_text(fld, index="n"):
    if isinstance(fld.reset, IndexReset):
        return f"0x{fld.reset.base:X} + 0x{fld.reset.step:X} {index}"
    if callable(fld.reset):
        values = {name: fld.reset(build) for name, build in BUILDS.items()}
        return f"{values['large']} / {values['small']}"
    if fld.reset < 100:
        return str(fld.reset)
    return f"0x{fld.reset:X}"


def simple_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * width for width in widths)
    out = [rule, "  ".join(cell.ljust(width) for cell, width in zip(header, widths)).rstrip(), rule]
    for row in rows:
        out.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    out.append(rule)
    return out


def rst_group(regs):
    header = ["Offset", "Register", "Bits", "Field", "Access", "Reset", "Meaning"]
    rows = []
    for reg in regs:
        for fld in reg.fields:
            rows.append([f"``{offset_text(reg)}``", f"``{name_text(reg)}``", fld.bits_text(),
                         fld.name, ACCESS_TEXT[fld.access], reset_text(fld, reg.index),
                         fld.meaning])
    return simple_table(header, rows)


def rst_counts(regs):
    header = ["Register", "Entries", "Stride"]
    rows = []
    for reg in regs:
        if reg.count is not None:
            rows.append([f"``{name_text(reg)}``", reg.count_text(), f"0x{reg.stride:X}"])
    return simple_table(header, rows) if rows else []


def rst_blocks(groups):
    """Return the generated blocks, keyed by marker name."""
    blocks = {}
    for title, kind, regs in groups:
        key = re.sub(r"[^a-z]+", "-", title.lower()).strip("-")
        lines = rst_group(regs)
        counts = rst_counts(regs)
        if counts:
            lines += [""] + counts
        blocks[key] = lines
    return blocks


BEGIN = ".. regmap-begin: "
END = ".. regmap-end"


def doc_text(groups, text):
    blocks = rst_blocks(groups)
    out = []
    lines = text.split("\n")
    position = 0
    seen = set()
    while position < len(lines):
        line = lines[position]
        out.append(line)
        position += 1
        if not line.startswith(BEGIN):
            continue
        key = line[len(BEGIN):].strip()
        if key not in blocks:
            raise SystemExit(f"unknown register table {key}")
        seen.add(key)
        while position < len(lines) and lines[position] != END:
            position += 1
        if position == len(lines):
            raise SystemExit(f"register table {key} has no end marker")
        out += [""] + blocks[key] + [""]
        out.append(END)
        position += 1
    missing = set(blocks) - seen
    if missing:
        raise SystemExit(f"register tables missing from the document: {sorted(missing)}")
    return "\n".join(out)


def outputs(groups):
    return {
        HEADER_PATH: c_text(groups),
        PACKAGE_PATH: sv_text(groups),
        DOC_PATH: doc_text(groups, DOC_PATH.read_text()),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="fail if a generated file differs from the description")
    parser.add_argument("--expect", action="store_true",
                        help="write the testbench tables to $MSK_BUILD_DIR/regs")
    args = parser.parse_args()

    groups = describe()
    check_layout(groups)
    print(f"register description: {len(all_registers(groups))} registers, layout checked")

    if args.expect:
        build_dir = os.environ.get("MSK_BUILD_DIR")
        if not build_dir:
            print("TEST FAILED: MSK_BUILD_DIR is not set")
            return 1
        write_expect(groups, Path(build_dir) / "regs")
        return 0

    failed = False
    for path, text in outputs(groups).items():
        relative = path.relative_to(ROOT)
        if args.check:
            if not path.exists() or path.read_text() != text:
                print(f"out of step with the description: {relative}")
                failed = True
            else:
                print(f"in step: {relative}")
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
            print(f"wrote {relative}")
    if args.check:
        print("TEST FAILED" if failed else "TEST PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
