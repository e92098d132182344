"""Tentative detector per the tentative detector chapter."""

from dataclasses import dataclass, field as dataclass_field

from .fe import FLAG_FREEZE
from .fixed import sfield

DELAY = 8
LATENCY = 4
FILL = 10
FREEZE_SPAN = 11
PM_W = 17
ERROR_LIMIT = 127
SURVIVOR_MASK = 0xFF


def target_taps(value):
    """(T0, T1, T2) of a DET_TARGET image."""
    return tuple(sfield(value, 8 * index, 8) for index in range(3))


def bipolar(bit):
    return 1 if bit else -1


def less(x, y):
    """Wrapped comparison of two path metrics: bit 16 of (x - y) set."""
    return bool(((x - y) % (1 << PM_W)) >> (PM_W - 1))


@dataclass
class TentativeWord:
    cycle: int
    slot: int
    valid: bool
    bit: int = 0
    y: int = 0
    s: int = 0
    flags: int = 0


@dataclass
class TentativeTrack:
    """Per-track state: path metrics, survivors, history and counters."""

    metrics: list = dataclass_field(default_factory=lambda: [0] * 4)
    survivors: list = dataclass_field(default_factory=lambda: [0] * 4)
    delayed: list = dataclass_field(default_factory=list)
    history: list = dataclass_field(default_factory=lambda: [0, 0])
    steps: int = 0
    since_freeze: int = 0

    def clear(self):
        self.__init__()

    def step(self, y, flags, taps, taps_late):
        """One valid word. Returns (valid, bit, y, s, flags) of step k - 8."""
        t0, t1, t2 = taps
        branch = []
        for b in range(8):
            error = y - (bipolar(b >> 2 & 1) * t0 + bipolar(b >> 1 & 1) * t1
                         + bipolar(b & 1) * t2)
            branch.append(min(abs(error), ERROR_LIMIT) ** 2)
        metrics = []
        survivors = []
        for state in range(4):
            p0 = 2 * (state & 1)
            p1 = p0 + 1
            c0 = (self.metrics[p0] + branch[2 * state]) % (1 << PM_W)
            c1 = (self.metrics[p1] + branch[2 * state + 1]) % (1 << PM_W)
            chosen, value = (p1, c1) if less(c1, c0) else (p0, c0)
            metrics.append(value)
            survivors.append(((self.survivors[chosen] << 1) | (state & 1)) & SURVIVOR_MASK)
        self.metrics = metrics
        self.survivors = survivors
        best = 0
        for state in range(1, 4):
            if less(metrics[state], metrics[best]):
                best = state
        decision = (survivors[best] >> 7) & 1

        self.delayed = (self.delayed + [(y, flags)])[-(DELAY + 1):]
        self.since_freeze = 0 if flags & FLAG_FREEZE else min(self.since_freeze + 1,
                                                               FREEZE_SPAN)
        old_y, old_flags = self.delayed[0] if len(self.delayed) == DELAY + 1 else (0, 0)
        h1, h2 = self.history
        a0, a1, a2 = bipolar(decision), bipolar(h1), bipolar(h2)
        s = a0 * taps_late[0] + a1 * taps_late[1] + a2 * taps_late[2]
        out_flags = old_flags & ~FLAG_FREEZE
        if self.since_freeze < FREEZE_SPAN:
            out_flags |= FLAG_FREEZE
        valid = self.steps >= FILL
        self.history = [decision, h1]
        self.steps += 1
        return valid, decision, old_y, s, out_flags


class TentativeDetector:
    """Cycle model of rft_tdet for one lane.

    target(slot, cycle) gives the track's DET_TARGET image as stat_target
    carries it, and enabled(slot, cycle) its ENABLE bit.
    """

    def __init__(self, tracks_per_lane, target, enabled):
        self.tracks_per_lane = tracks_per_lane
        self.target = target
        self.enabled = enabled
        self.tracks = {slot: TentativeTrack() for slot in range(4)}

    def word(self, eq_word):
        """The tentative word that the equalizer word of one cycle yields."""
        cycle = eq_word.cycle + LATENCY
        slot = eq_word.slot
        if slot >= self.tracks_per_lane:
            return TentativeWord(cycle, slot, False)
        track = self.tracks[slot]
        if not self.enabled(slot, eq_word.cycle):
            track.clear()
            return TentativeWord(cycle, slot, False)
        if not eq_word.valid:
            return TentativeWord(cycle, slot, False)
        taps = target_taps(self.target(slot, eq_word.cycle))
        taps_late = target_taps(self.target(slot, eq_word.cycle + 3))
        valid, bit, y, s, flags = track.step(eq_word.value, eq_word.flags, taps, taps_late)
        if not valid:
            return TentativeWord(cycle, slot, False)
        return TentativeWord(cycle, slot, True, bit, y, s, flags)

    def run(self, eq_words):
        return [self.word(word) for word in eq_words]


def tdet_track(y, flags, target):
    """Tentative words of one track's valid equalizer words, from enable on.

    target is a (T0, T1, T2) tuple. Returns (bit, y, s, flags) for every
    word that leaves valid, the first one carrying y(2).
    """
    track = TentativeTrack()
    out = []
    for value, word_flags in zip(y, flags):
        valid, bit, old_y, s, out_flags = track.step(value, word_flags, target, target)
        if valid:
            out.append((bit, old_y, s, out_flags))
    return out
