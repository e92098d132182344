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


# gain loop

# AGC_LOOP fields as (lsb, width)
LOOP_EN = (0, 1)
SEARCH_EN = (1, 1)
ERR_MIN = (6, 2)
ERR_MIN_UNIT = 16
ACQ_SHIFT = (8, 4)
TRK_SHIFT = (12, 4)
VGA_LATENCY = (16, 4)
SEARCH_STEP = (20, 4)
SEARCH_DWELL = (24, 8)
STATE_DELAY = 2

SETTLE = 96
SETTLE_ACQ = 4
WINDOW_HIGH = 5 << 15
WINDOW_LOW = 5 << 13
G_MAX = (1 << 18) - 1
VGA_STEP = 16
EVT_SAT = 0


def _clamp(value, low, high):
    return max(low, min(high, value))


@dataclass
class GainLoopConfig:
    """AGC_LOOP fields."""

    loop_en: bool
    acq_shift: int
    trk_shift: int
    latency: int
    search_step: int
    search_dwell: int
    search_en: bool

    @classmethod
    def from_register(cls, value):
        return cls(bool(field(value, *LOOP_EN)), field(value, *ACQ_SHIFT),
                   field(value, *TRK_SHIFT), field(value, *VGA_LATENCY),
                   field(value, *SEARCH_STEP), field(value, *SEARCH_DWELL),
                   bool(field(value, *SEARCH_EN)))


@dataclass
class GainTrack:
    """Per-track state of the gain loop."""

    gain: int = 0
    vga: int = 0
    hold: int = 0
    direction: int = 0
    short: bool = False
    dwell: int = 0
    clip: bool = False

    def load(self, agc_cfg):
        self.gain = field(agc_cfg, 0, 10) << 8
        self.vga = field(agc_cfg, 16, 8)
        self.hold = 0
        self.direction = 0
        self.short = False
        self.dwell = 0
        self.clip = False

    def slot(self, config, search, acq, hold_hw, saturated, dropout, gerr, derr, load):
        """One slot of an enabled track with the loop on."""
        busy = self.hold > 0
        adapt = not busy and not hold_hw and not search
        if load is not None:
            self.gain = load << 8
        elif adapt:
            if acq and gerr is not None:
                self.gain = _clamp(self.gain - ((gerr << 16) >> config.acq_shift), 0, G_MAX)
            elif not acq and derr is not None:
                self.gain = _clamp(self.gain - ((derr << 16) >> config.trk_shift), 0, G_MAX)

        self.hold = self.hold - 1 if busy else 0
        if self.direction and self.hold == (SETTLE_ACQ if self.short else SETTLE):
            self.gain = self.gain >> 1 if self.direction > 0 else min(self.gain << 1, G_MAX)
            self.direction = 0

        # a step leaves G at least 1.6 times inside the far edge, which is
        # the window's hysteresis
        if adapt:
            settle = max(config.latency, 1) + (SETTLE_ACQ if acq else SETTLE)
            if self.gain >= WINDOW_HIGH and self.vga <= 255 - VGA_STEP:
                self.vga += VGA_STEP
                self.direction = 1
                self.hold = settle
                self.short = acq
            elif self.gain < WINDOW_LOW and self.vga >= VGA_STEP:
                self.vga -= VGA_STEP
                self.direction = -1
                self.hold = settle
                self.short = acq

        if search and config.search_en:
            self.clip = self.clip or (saturated and self.dwell >= config.latency)
            self.dwell = (self.dwell + 1) % 256
            if self.dwell == config.search_dwell:
                if self.clip:
                    self.vga = max(self.vga - config.search_step, 0)
                elif dropout:
                    self.vga = min(self.vga + config.search_step, 255)
                self.dwell = 0
                self.clip = False
        else:
            self.dwell = 0
            self.clip = False


def tentative_gain_error(y, s, flags, freeze_flag, err_min=0):
    """Pending value of a tentative word, or None when it is not kept.

    err_min is AGC_LOOP.ERR_MIN of the track in the cycle the word arrives."""
    if s == 0 or abs(s) < ERR_MIN_UNIT * err_min or flags & freeze_flag:
        return None
    return (y - s) if s > 0 else (s - y)
