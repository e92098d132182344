"""Equalizer FIR per the equalizer chapter."""

from . import regmap
from .fe import FLAG_ERASE, FLAG_FREEZE, FLAG_SLIP, Word
from .fixed import sat, sfield

LATENCY = 4
Y_W = 8


def main_tap(taps):
    return taps // 2


def filter_output(line, coefs):
    """line[i] is z_(k-i) as (sample, flags). Returns (y, flags)."""
    taps = len(coefs)
    acc = sum(coefs[index] * line[index][0] for index in range(taps))
    y = sat((acc + (1 << 8)) >> 9, Y_W)
    main = line[main_tap(taps)][1]
    flags = main & (FLAG_ERASE | FLAG_SLIP)
    if any(entry[1] & FLAG_FREEZE for entry in line[:taps]):
        flags |= FLAG_FREEZE
    return y, flags


def fir_track(z, flags, coefs, eq_cfg=0):
    """Equalize one track's interpolants.

    z and flags hold the track's input words in order, with None in z for an
    invalid word. coefs is a list of FIR_TAPS coefficients, or a dict
    {input index: list} of sets that apply from that input word on (index 0
    must be present). eq_cfg has no effect in this release. Returns
    (y, flags) for every valid input word.
    """
    del eq_cfg
    if not isinstance(coefs, dict):
        coefs = {0: coefs}
    current = coefs[0]
    taps = len(current)
    line = [(0, 0)] * taps
    out = []
    for index, (sample, word_flags) in enumerate(zip(z, flags)):
        current = coefs.get(index, current)
        if sample is None:
            continue
        line = [(sample, word_flags)] + line[:taps - 1]
        out.append(filter_output(line, current))
    return out


class Equalizer:
    """Cycle model of rft_eq for one lane.

    coef_writes(slot) lists (cycle, index, value) of FIR_COEF writes as seen
    on the unit register bus, and a write applies from the first word of
    the track at the input after that cycle.
    """

    def __init__(self, tracks_per_lane, fir_taps, track_regs, coef_writes):
        self.tracks_per_lane = tracks_per_lane
        self.fir_taps = fir_taps
        self.track_regs = track_regs
        self.coef_writes = coef_writes

    def run(self, itr_words):
        reset = [0] * self.fir_taps
        reset[main_tap(self.fir_taps)] = regmap.MAIN_TAP_RESET
        coefs = {slot: list(reset) for slot in range(4)}
        lines = {slot: [(0, 0)] * self.fir_taps for slot in range(4)}
        pending = {slot: sorted(self.coef_writes(slot)) if slot < self.tracks_per_lane else []
                   for slot in range(4)}
        out = []
        for word in itr_words:
            slot = word.slot
            while pending[slot] and pending[slot][0][0] < word.cycle:
                _, index, value = pending[slot].pop(0)
                if index < self.fir_taps:
                    coefs[slot][index] = sfield(value, 0, 10)
            cycle = word.cycle + LATENCY
            if slot >= self.tracks_per_lane:
                out.append(Word(cycle, slot, False))
                continue
            ctrl = self.track_regs(slot).value(regmap.TRK_CTRL, word.cycle)
            if not word.valid:
                # A disabled track's line is cleared by its invalid words only,
                # so interpolants already in flight keep their outputs.
                if not (ctrl >> regmap.CTRL_ENABLE) & 1:
                    lines[slot] = [(0, 0)] * self.fir_taps
                out.append(Word(cycle, slot, False))
                continue
            lines[slot] = [(word.value, word.flags)] + lines[slot][:self.fir_taps - 1]
            y, flags = filter_output(lines[slot], coefs[slot])
            out.append(Word(cycle, slot, True, y, flags))
        return out
