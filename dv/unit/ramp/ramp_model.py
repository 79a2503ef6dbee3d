"""Ramp limiter reference model"""

from collections import deque
from dataclasses import dataclass, field

NUM_CLASSES = 3
CORES_PER_RAIL = 8
REQUESTERS = NUM_CLASSES * CORES_PER_RAIL
NUM_LEVELS = 16
RESET_SIZE = (1 << 27) - 1
RESET_STEP = (1 << 24) - 1
RESET_STEPS = [0x0FFFFF + 0x100000 * level for level in range(NUM_LEVELS)]
RESET_HOLD = (1 << 16) - 1
LONGEST_MAX = (1 << 16) - 1
GRANT_DELAY = 2
CANDIDATE_DELAY = 2
WAIT_MAX = (1 << 16) - 1
RESET_AGE = 128
SLOTS = 15


@dataclass
class RampConfig:
    """Register fields seen by the limiter in one cycle, at reset by default."""

    max: int = 1
    size: int = RESET_SIZE
    rate: int = 1
    time: int = RESET_HOLD
    age: int = RESET_AGE
    steps: list = field(default_factory=lambda: list(RESET_STEPS))


@dataclass
class RampInputs:
    """Requests of one cycle, each list indexed [class][core]."""

    rst_n: int
    req: list
    from_level: list
    to_level: list
    full: list
    cfg: RampConfig
    warm_rst: int = 0


@dataclass
class RampOutputs:
    """Grants and status seen in one cycle."""

    grant: list
    hold: list
    waiting: list
    longest: list
    active: list
    tokens: list


def step_of(cfg, full, from_level, to_level):
    """Current step of one request in 2^-16 A."""
    if full:
        return cfg.steps[to_level]
    return max(cfg.steps[to_level] - cfg.steps[from_level], 0)


def refill_cycles(amount, rate):
    """Cycles of refill that bring amount tokens, None if never."""
    if amount == 0:
        return 0
    if rate == 0:
        return None
    return -(-amount // rate)


def bound_terms(cfg):
    """J, G and E of the chapter, or None when the refill is zero."""
    refill = refill_cycles(min(max(cfg.steps), cfg.size), cfg.rate)
    if refill is None:
        return None
    slots = max(cfg.max, 1)
    gap = 2 + max(1, refill)
    extra = max(0, cfg.time + 3 - slots * gap)
    rounds = ((REQUESTERS - 1) // slots) * extra
    return refill, gap, rounds


def latency_bound(cfg):
    """Cycles from a burst of all 24 requests of a rail to its last grant."""
    terms = bound_terms(cfg)
    if terms is None:
        return None
    refill, gap, rounds = terms
    return 2 + max(2, refill, cfg.time) + (REQUESTERS - 1) * gap + rounds


def request_bound(cfg):
    """Cycles from any request to its grant, W of the chapter."""
    terms = bound_terms(cfg)
    fill = refill_cycles(cfg.size, cfg.rate)
    if terms is None or fill is None:
        return None
    _, gap, rounds = terms
    return (2 + max(2, cfg.age + 1) + max(2, fill + 1, cfg.time + 2)
            + (REQUESTERS - 1) * gap + rounds)


class RailState:
    """Bucket, slots, pointer and decision pipeline of one rail."""

    def __init__(self, slots=()):
        self.tokens = 0
        self.slots = list(slots)
        self.pointer = 0
        self.decisions = {}
        self.blocked_until = -1
        self.waiting = 0
        self.longest = 0
        self.longest_updates = {}

    def active(self, cycle):
        return sum(1 for start, end in self.slots if start <= cycle <= end)


class RampModel:
    """Cycle-accurate limiter for every rail.

    cycle() takes the inputs of one cycle and returns the outputs seen in
    it, then applies the edge at its end. The grant of a decision in cycle x
    comes in cycle x+2, qualified by the request of that cycle, so it is
    settled only once the inputs of cycle x+2 are known.
    """

    def __init__(self, cores, rails):
        self.cores = cores
        self.rails = rails
        self.cycle_index = 0
        self.history = deque(maxlen=4)
        self.state = [RailState() for _ in range(rails)]
        self.reset(0, 0)
        self.decisions = []
        self.withdrawn = []

    def reset(self, next_cycle, warm):
        """One reset cycle ending before next_cycle."""
        busy = [(next_cycle, next_cycle + RESET_HOLD - 1)] * SLOTS if warm else []
        self.state = [RailState(busy) for _ in range(self.rails)]
        self.history.clear()
        self.raised = {}
        self.previous_req = None

    def requester(self, rail, index):
        """(class, core) of requester index of a rail."""
        return index // CORES_PER_RAIL, rail * CORES_PER_RAIL + index % 8

    def past(self, cycle, back):
        """Inputs of cycle - back, or None if before reset or out of range."""
        for when, inputs in self.history:
            if when == cycle - back:
                return inputs
        return None

    def decide(self, cycle, rail, inputs):
        """Winner of the decision of one rail in this cycle, or None."""
        state = self.state[rail]
        earlier = self.past(cycle, CANDIDATE_DELAY)
        before = self.past(cycle, 1)
        if cycle <= state.blocked_until or earlier is None or before is None:
            return None
        cfg = inputs.cfg
        if state.active(cycle) >= max(cfg.max, 1):
            return None
        step_cfg = earlier.cfg
        age_cfg = before.cfg
        candidates = []
        for offset in range(REQUESTERS):
            index = (state.pointer + offset) % REQUESTERS
            kind, core = self.requester(rail, index)
            if not (earlier.req[kind][core] and before.req[kind][core]
                    and inputs.req[kind][core]):
                continue
            waited = min(cycle - 1 - self.raised[(kind, core)], WAIT_MAX)
            candidates.append((index, kind, core, waited >= age_cfg.age))

        # Aged requests only, each on a full bucket
        if any(aged for *_, aged in candidates):
            if state.tokens < cfg.size:
                return None
            return next(index for index, *_, aged in candidates if aged)

        for index, kind, core, _ in candidates:
            step = step_of(step_cfg, earlier.full[kind][core],
                           earlier.from_level[kind][core],
                           earlier.to_level[kind][core])
            if step <= state.tokens or state.tokens >= cfg.size:
                return index
        return None

    def cycle(self, inputs):
        """Return the outputs of this cycle and advance to the next."""
        t = self.cycle_index
        self.cycle_index += 1
        grant = [[0] * self.cores for _ in range(NUM_CLASSES)]
        winners = [None] * self.rails

        # Grants of the decisions two cycles back, qualified by this cycle's request
        if inputs.rst_n:
            for rail, state in enumerate(self.state):
                won = state.decisions.pop(t - GRANT_DELAY, None)
                if won is None:
                    continue
                kind, core = self.requester(rail, won)
                if inputs.req[kind][core]:
                    grant[kind][core] = 1
                    winners[rail] = won
                    state.decisions.pop(t - 1, None)
                    state.blocked_until = t
                else:
                    self.withdrawn.append((t, rail, won))
        hold = [int(any(inputs.req[k][c] and not grant[k][c]
                        for k in range(NUM_CLASSES)))
                for c in range(self.cores)]
        outputs = RampOutputs(
            grant=grant, hold=hold,
            waiting=[s.waiting for s in self.state],
            longest=[s.longest for s in self.state],
            active=[s.active(t) for s in self.state],
            tokens=[s.tokens for s in self.state])

        if not inputs.rst_n:
            self.reset(t + 1, inputs.warm_rst)
            return outputs

        # Raise cycles, counted from the first cycle after reset
        for k in range(NUM_CLASSES):
            for c in range(self.cores):
                if inputs.req[k][c] and (self.previous_req is None
                                         or not self.previous_req[k][c]):
                    self.raised[(k, c)] = t
        self.previous_req = [list(row) for row in inputs.req]
        self.history.append((t, inputs))

        cfg = inputs.cfg
        for rail, state in enumerate(self.state):
            # Decision of this cycle, unless a grant of this cycle cancels it
            winner = self.decide(t, rail, inputs)
            if winner is not None:
                state.decisions[t] = winner
                self.decisions.append((t, rail, winner))

            # Charge, slot and pointer of this cycle's grant
            charge = 0
            won = winners[rail]
            if won is not None:
                kind, core = self.requester(rail, won)
                source = self.past(t, 3)
                step = step_of(source.cfg, source.full[kind][core],
                               source.from_level[kind][core],
                               source.to_level[kind][core])
                charge = min(step, state.tokens)
                if cfg.time:
                    state.slots.append((t + 1, t + cfg.time))
                state.pointer = (won + 1) % REQUESTERS
            state.slots = [s for s in state.slots if s[1] > t]
            state.tokens = min(max(state.tokens - charge, 0) + cfg.rate,
                               cfg.size)

            # Waiting count and longest wait
            first = rail * CORES_PER_RAIL
            state.waiting = sum(
                1 for k in range(NUM_CLASSES)
                for c in range(first, first + CORES_PER_RAIL)
                if inputs.req[k][c] and not grant[k][c])
            waits = [t - self.raised[(k, c)]
                     for k in range(NUM_CLASSES)
                     for c in range(first, first + CORES_PER_RAIL)
                     if grant[k][c]]
            if waits:
                state.longest_updates[t + 2] = max(waits)
            if t + 1 in state.longest_updates:
                state.longest = min(max(state.longest,
                                        state.longest_updates.pop(t + 1)),
                                    LONGEST_MAX)
        return outputs
