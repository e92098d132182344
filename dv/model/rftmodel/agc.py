"""Fine gain and AFE control bus of one lane, per the gain chapter."""

from dataclasses import dataclass

from . import regmap
from .fe import Word
from .fixed import field, sat

LATENCY = 1
SAMPLE_W = 10


def fine_gain(sample, gain):
    """One gain word: sat((sample * FINE_GAIN + 2^7) >> 8, 10)."""
    return sat((sample * gain + (1 << 7)) >> 8, SAMPLE_W)


@dataclass
class AfeUpdate:
    cycle: int
    slot: int
    vga: int
    offset: int


class Gain:
    """Cycle model of rft_agc fed with the front end's words."""

    def __init__(self, tracks_per_lane, track_regs):
        self.tracks_per_lane = tracks_per_lane
        self.track_regs = track_regs

    def run(self, fe_words):
        """Returns (gain words, AFE updates) for the front end's output words."""
        words = []
        updates = []
        record = {}
        enabled_before = {}
        for word in fe_words:
            cycle = word.cycle
            if word.slot < self.tracks_per_lane:
                regs = self.track_regs(word.slot)
                cfg = regs.value(regmap.AGC_CFG, cycle)
                enabled = (regs.value(regmap.TRK_CTRL, cycle) >> regmap.CTRL_ENABLE) & 1
                vga = field(cfg, 16, 8)
                codes = (vga, word.ofs_code)
                first = word.slot not in record
                rising = enabled and not enabled_before.get(word.slot, 1)
                if first or rising or record[word.slot] != codes:
                    updates.append(AfeUpdate(cycle + LATENCY, word.slot, vga, word.ofs_code))
                    record[word.slot] = codes
                enabled_before[word.slot] = enabled
                value = fine_gain(word.value, field(cfg, 0, 10)) if word.valid else 0
            else:
                value = 0
            words.append(Word(cycle + LATENCY, word.slot, word.valid, value,
                              word.flags if word.valid else 0))
        return words, updates


def gain_track(samples, gains):
    """Fine gain of one track's samples; gains is one FINE_GAIN per sample or a constant."""
    if isinstance(gains, int):
        gains = [gains] * len(samples)
    return [fine_gain(sample, gain) for sample, gain in zip(samples, gains)]
