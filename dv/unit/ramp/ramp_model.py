"""Ramp limiter reference model"""

from collections import deque
from dataclasses import dataclass, field

NUM_CLASSES = 3
CORES_PER_RAIL = 8
REQUESTERS = NUM_CLASSES * CORES_PER_RAIL
NUM_LEVELS = 16
RESET_TOKENS = (1 << 27) - 1
LONGEST_MAX = (1 << 16) - 1
DECISION_GAP = 3
GRANT_DELAY = 3
CANDIDATE_DELAY = 2
WAIT_MAX = (1 << 16) - 1
RESET_AGE = 128


@dataclass
class RampConfig:
    """Register fields seen by the limiter in one cycle."""

    max: int = 8
    size: int = RESET_TOKENS
    rate: int = (1 << 24) - 1
    time: int = 0
    age: int = RESET_AGE
    steps: list = field(default_factory=lambda: [0] * NUM_LEVELS)


@dataclass
class RampInputs:
    """Requests of one cycle, each list indexed [class][core]."""

    rst_n: int
    req: list
    from_level: list
    to_level: list
    full: list
    cfg: RampConfig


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
    return 3 + max(2, refill, cfg.time) + (REQUESTERS - 1) * gap + rounds


def request_bound(cfg):
    """Cycles from any request to its grant, W of the chapter."""
    terms = bound_terms(cfg)
    fill = refill_cycles(cfg.size, cfg.rate)
    if terms is None or fill is None:
        return None
    _, gap, rounds = terms
    return (3 + max(2, cfg.age + 1) + max(2, fill + 1, cfg.time + 2)
            + (REQUESTERS - 1) * gap + rounds)


class RailState:
    """Bucket, slots, pointer and decision pipeline of one rail."""

    def __init__(self):
        self.tokens = RESET_TOKENS
        self.slots = []
        self.pointer = 0
        self.next_decision = 0
        self.charges = {}
        self.grants = {}
        self.waiting = 0
        self.longest = 0
        self.longest_updates = {}

    def active(self, cycle):
        return sum(1 for start, end in self.slots if start <= cycle <= end)


class RampModel:
    """Cycle-accurate limiter for every rail.

    cycle() takes the inputs of one cycle and returns the outputs seen in
    it, then applies the edge at its end.
    """

    def __init__(self, cores, rails):
        self.cores = cores
        self.rails = rails
        self.cycle_index = 0
        self.history = deque(maxlen=4)
        self.reset(0)
        self.decisions = []

    def reset(self, next_cycle):
        self.state = [RailState() for _ in range(self.rails)]
        for rail in self.state:
            rail.next_decision = next_cycle
        self.history.clear()
        self.raised = {}
        self.previous_req = None
        self.recent_grants = {}

    def requester(self, rail, index):
        """(class, core) of requester index of a rail."""
        return index // CORES_PER_RAIL, rail * CORES_PER_RAIL + index % 8

    def past(self, cycle, back):
        """Inputs of cycle - back, or None if before reset or out of range."""
        for when, inputs in self.history:
            if when == cycle - back:
                return inputs
        return None

    def granted_in(self, cycle, rail, index):
        return index in self.state[rail].grants.get(cycle, ())

    def decide(self, cycle, rail, inputs):
        """Winner of the decision of one rail in this cycle, or None."""
        state = self.state[rail]
        earlier = self.past(cycle, CANDIDATE_DELAY)
        if cycle < state.next_decision or earlier is None:
            return None
        cfg = inputs.cfg
        if state.active(cycle) >= max(cfg.max, 1):
            return None
        step_cfg = earlier.cfg
        age_cfg = self.past(cycle, 1).cfg
        candidates = []
        for offset in range(REQUESTERS):
            index = (state.pointer + offset) % REQUESTERS
            kind, core = self.requester(rail, index)
            if not earlier.req[kind][core]:
                continue
            if any(self.granted_in(cycle - back, rail, index)
                   for back in range(CANDIDATE_DELAY + 1)):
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
        if inputs.rst_n:
            for rail, state in enumerate(self.state):
                for index in state.grants.get(t, ()):
                    kind, core = self.requester(rail, index)
                    grant[kind][core] = 1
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
            self.reset(t + 1)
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
            # Decision of this cycle
            winner = self.decide(t, rail, inputs)
            if winner is not None:
                state.next_decision = t + DECISION_GAP
                state.charges[t + 2] = winner
                state.grants.setdefault(t + GRANT_DELAY, set()).add(winner)
                self.decisions.append((t, rail, winner))

            # Charge, slot and pointer of the decision two cycles back
            charge = 0
            if t in state.charges:
                won = state.charges.pop(t)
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
            state.grants.pop(t - CANDIDATE_DELAY, None)
        return outputs
