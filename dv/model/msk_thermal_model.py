"""Thermal manager reference model"""

from dataclasses import dataclass

import numpy as np

TEMP_W = 10
STATE_W = 18
STATE_FRAC = 8
TOP_LEVEL = 15
TIMER_MAX = (1 << 16) - 1


@dataclass
class ThermalConfig:
    """Configuration fields read by the thermal manager."""

    filt_shift: int = 0
    trip_limit: int = 1023
    trip_level: int = 15
    crit_limit: int = 1023
    hot_level: int = 15
    hot_hold: int = 0


@dataclass
class ThermalOutputs:
    """Outputs present during one cycle."""

    temp: np.ndarray
    trip: np.ndarray
    cap: np.ndarray
    trip_set: np.ndarray
    ext_hot: int
    ext_hot_set: int
    critical: int
    critical_set: int


def filter_update(state, sample, shift, first):
    """Return the filter state after one sample (Python ints).

    first:  True for the first sample since reset.
    """
    target = sample << STATE_FRAC
    if first:
        return target
    return state + ((target - state) >> shift)


class ThermalModel:
    """State of the thermal manager for ``num_cores`` cores."""

    def __init__(self, num_cores):
        self.num_cores = num_cores
        self.reset()

    def reset(self):
        """Load the reset values of every register."""
        n = self.num_cores
        self.state = np.zeros(n, dtype=np.int64)
        self.sampled = np.zeros(n, dtype=bool)
        self.trip = np.zeros(n, dtype=bool)
        self.trip_set = np.zeros(n, dtype=bool)
        self.cap = np.full(n, TOP_LEVEL, dtype=np.int64)
        self.sync1 = 0
        self.sync2 = 0
        self.hold = 0
        self.ext_hot = 0
        self.ext_hot_set = 0
        self.critical = 0
        self.critical_set = 0

    def outputs(self):
        """Return the outputs of the current cycle."""
        return ThermalOutputs(temp=self.state >> STATE_FRAC,
                              trip=self.trip.copy(),
                              cap=self.cap.copy(),
                              trip_set=self.trip_set.copy(),
                              ext_hot=self.ext_hot,
                              ext_hot_set=self.ext_hot_set,
                              critical=self.critical,
                              critical_set=self.critical_set)

    def step(self, rst_n, temp_code, temp_valid, ext_hot_in, cfg, warm_rst=0):
        """Run one cycle and return the outputs seen in it.

        The inputs are those present during the cycle. Every output is a
        register or a function of registers, so the returned values are
        those before the edge that ends the cycle, and the state is then
        advanced by that edge. A reset cycle with warm_rst high (a reset of
        the block alone) keeps a latched critical shutdown, and every cap
        is then 0.
        """
        seen = self.outputs()
        if not rst_n:
            critical = self.critical if warm_rst else 0
            self.reset()
            self.critical = critical
            if critical:
                self.cap[:] = 0
            return seen
        temp_code = np.asarray(temp_code, dtype=np.int64)
        temp_valid = np.asarray(temp_valid, dtype=bool)

        # Compare and hot state of this cycle
        filtered = self.state >> STATE_FRAC
        trip_now = filtered >= cfg.trip_limit
        hot_active = self.sync2 == 1 or self.hold != 0
        crit_hit = bool(np.any(temp_valid & (temp_code >= cfg.crit_limit)))

        # Caps
        cap = np.full(self.num_cores, TOP_LEVEL, dtype=np.int64)
        cap = np.where(trip_now, np.minimum(cap, cfg.trip_level), cap)
        if hot_active:
            cap = np.minimum(cap, cfg.hot_level)
        if self.critical:
            cap[:] = 0

        # Filter update
        target = temp_code << STATE_FRAC
        update = self.state + ((target - self.state) >> cfg.filt_shift)
        update = np.where(self.sampled, update, target)
        new_state = np.where(temp_valid, update, self.state)

        # Hold counter
        if self.sync2:
            new_hold = cfg.hot_hold
        elif self.hold != 0:
            new_hold = self.hold - 1
        else:
            new_hold = 0

        # Register everything
        self.trip_set = trip_now & ~self.trip
        self.trip = trip_now
        self.cap = cap
        self.ext_hot_set = int(hot_active and not self.ext_hot)
        self.ext_hot = int(hot_active)
        new_critical = int(self.critical or crit_hit)
        self.critical_set = int(new_critical and not self.critical)
        self.critical = new_critical
        self.state = new_state
        self.sampled = self.sampled | temp_valid
        self.sync2 = self.sync1
        self.sync1 = int(ext_hot_in)
        self.hold = new_hold
        return seen
