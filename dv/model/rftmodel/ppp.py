"""Post-processor per the post-processor chapter: parity, signed error-event
correlator and correction, behind a delay of 68 of the track's decisions."""

from dataclasses import dataclass, replace

from . import regmap
from .fixed import field, sfield
from .fe import FLAG_ERASE, FLAG_FREEZE
from .frm import PAR_CORRECTED, PAR_FAIL

LATENCY = 4
BYPASS_LATENCY = 1
DELAY = 68
NUM_EVENTS = 8
EVENT_BITS = 8
Q_MIN = -2048
Q_MAX = 2047

EVT_PARITY_FAIL = 10
EVT_CORRECTED = 11

CFG_ENABLE = 16


@dataclass(frozen=True)
class ErrorEvent:
    mask: int
    sign: int
    enabled: bool

    @classmethod
    def from_register(cls, value):
        return cls(field(value, 0, 8), field(value, 8, 8), bool((value >> 16) & 1))

    @property
    def usable(self):
        return self.enabled and bin(self.mask).count("1") % 2 == 1

    @property
    def span(self):
        """Index of the highest flip, the oldest decision the event touches."""
        return self.mask.bit_length() - 1

    def flips(self):
        """(n, sigma) of every flip, n places before the newest decision."""
        return [(n, 1 if (self.sign >> n) & 1 else -1)
                for n in range(EVENT_BITS) if (self.mask >> n) & 1]


def target_taps(value):
    """(T0, T1, T2) from a DET_TARGET image."""
    return sfield(value, 0, 8), sfield(value, 8, 8), sfield(value, 16, 8)


def energy(event, taps):
    """Energy of one signed event in metric units (64 squared equalizer units)."""
    changes = [0] * EVENT_BITS
    for n, sigma in event.flips():
        changes[EVENT_BITS - 1 - n] = -2 * sigma
    total = 0
    for q in range(EVENT_BITS + 2):
        delta = sum(taps[i] * changes[q - i] for i in range(3) if 0 <= q - i < EVENT_BITS)
        total += delta * delta
    return total // 64


def scaled(value):
    return max(Q_MIN, min(Q_MAX, value // 16))


@dataclass
class Kept:
    metric: int
    index: int
    decision: int


class PostTrack:
    """One track of the enabled unit. Every decision goes through step(),
    codeword bit or not, and the word of decision k leaves at decision k + 68.
    """

    def __init__(self):
        self.clear()

    def clear(self):
        self.count = 0
        self.bits = {}
        self.residual = {}
        self.q = {}
        self.words = {}
        self.raised = {}
        self.kept = None
        self.flagged = False

    def _bit(self, k):
        return self.bits.get(k, -1)

    def step(self, bit, y, word, taps, cfg, events, energies):
        """One decision. word is the framing word (CodewordBit) or None.

        Returns (leaving word or None, events raised with it).
        """
        k = self.count
        self.count += 1
        self.bits[k] = 1 if bit else -1
        self.words[k] = replace(word) if word is not None else None
        t0, t1, t2 = taps
        ideal = self.bits[k] * t0 + self._bit(k - 1) * t1 + self._bit(k - 2) * t2
        self.residual[k] = y - ideal
        j = k - 2
        if j >= 0:
            value = (t0 * self.residual.get(j, 0) + t1 * self.residual.get(j + 1, 0)
                     + t2 * self.residual[k])
            self.q[j] = scaled(value)
            self._place(j, cfg, events, energies)

        leaving = None
        raised = []
        old = k - DELAY
        if old >= 0:
            leaving = self.words.pop(old, None)
            raised = self.raised.pop(old, [])
        self.bits.pop(old - 10, None)
        self.residual.pop(old - 10, None)
        self.q.pop(old - 10, None)
        return leaving, raised

    def _place(self, j, cfg, events, energies):
        word = self.words.get(j)
        if word is None:
            return
        if word.bitpos == 0:
            self.kept = None
            self.flagged = False
        # an erased or frozen decision anywhere in the codeword rules out
        # every correction of it, but flags carried in from the mark or
        # training decisions before bit 0 do not count
        if word.flags & ~word.carried & (FLAG_ERASE | FLAG_FREEZE):
            self.flagged = True
        best = None
        for index, event in enumerate(events):
            if not event.usable or word.bitpos < event.span:
                continue
            flips = event.flips()
            if any(self._bit(j - n) != sigma for n, sigma in flips):
                continue
            metric = -sum(sigma * self.q.get(j - n, 0) for n, sigma in flips) - energies[index]
            if best is None or metric > best.metric:
                best = Kept(metric, index, j)
        if best is not None and (self.kept is None or best.metric > self.kept.metric):
            self.kept = best
        if word.bitpos == 63:
            self._close(j, word, cfg, events)

    def _close(self, j, word, cfg, events):
        if word.parity != PAR_FAIL:
            return
        raised = [EVT_PARITY_FAIL]
        threshold = field(cfg, 0, 8)
        if not self.flagged and self.kept is not None and self.kept.metric > -threshold:
            event = events[self.kept.index]
            for n, _ in event.flips():
                flipped = self.words[self.kept.decision - n]
                flipped.bit ^= 1
                flipped.rel = field(cfg, 8, 4)
            word.parity = PAR_CORRECTED
            raised.append(EVT_CORRECTED)
        self.raised[j] = raised


def post_track(decisions, target, cfg, event_registers):
    """Run one track's decisions (bit, y, word or None) through the enabled
    unit with fixed registers. Returns the leaving words and their events as
    (decision index, word, events)."""
    events = [ErrorEvent.from_register(value) for value in event_registers]
    taps = target_taps(target)
    energies = [energy(event, taps) for event in events]
    track = PostTrack()
    out = []
    for index, (bit, y, word) in enumerate(decisions):
        leaving, raised = track.step(bit, y, word, taps, cfg, events, energies)
        if leaving is not None:
            out.append((index, leaving, raised))
    return out


class PostProcessor:
    """Cycle model of rft_ppp for one lane.

    The input per slot is the framing unit's decision list, each item
    (cycle, bit, y, word or None) with the cycle in which the framing word
    leaves framing, or (cycle, None, None, None) for a slot of a disabled
    track. Returns per slot the output words as (cycle, CodewordBit) and the
    events as (cycle, code). While the unit is enabled the lane masks
    framing's PARITY_FAIL on the way to the registers, which the event dumps
    do not see, so framing's events are left as they are.
    """

    def __init__(self, tracks_per_lane, track_regs, global_value):
        self.tracks_per_lane = tracks_per_lane
        self.track_regs = track_regs
        self.global_value = global_value

    def run(self, decisions):
        words = {slot: [] for slot in range(self.tracks_per_lane)}
        raised = {slot: [] for slot in range(self.tracks_per_lane)}
        for slot in range(self.tracks_per_lane):
            track = PostTrack()
            cache = {}
            for cycle, bit, y, word in decisions.get(slot, []):
                out_cycle = cycle + LATENCY
                cfg = self.global_value(regmap.GLB_PPP_CFG, cycle)
                if bit is None:
                    track.clear()
                    continue
                if not (cfg >> CFG_ENABLE) & 1:
                    # disabled: the word passes one cycle later, and framing
                    # keeps PARITY_FAIL
                    track.clear()
                    if word is not None:
                        words[slot].append((cycle + BYPASS_LATENCY, word))
                    continue
                registers = tuple(self.global_value(regmap.GLB_PPP_EVENT_BASE + 4 * index, cycle)
                                  for index in range(NUM_EVENTS))
                target = self.track_regs(slot).value(regmap.DET_TARGET, cycle)
                key = (registers, target)
                if key not in cache:
                    events = [ErrorEvent.from_register(value) for value in registers]
                    taps = target_taps(target)
                    cache[key] = (events, taps, [energy(event, taps) for event in events])
                events, taps, energies = cache[key]
                leaving, codes = track.step(bit, y, word, taps, cfg, events, energies)
                if leaving is not None:
                    words[slot].append((out_cycle, leaving))
                    raised[slot].extend((out_cycle, code) for code in codes)
        return words, raised
