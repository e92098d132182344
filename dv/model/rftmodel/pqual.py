"""Preamble qualifier per the preamble qualifier chapter."""

from dataclasses import dataclass, field as dataclass_field

from .fe import FLAG_FREEZE
from .fixed import field

OFF = "off"
SEARCH = "search"
ACQ = "acq"
LOCK = "lock"

BLOCK = 16
SKIP_AFTER_STEP = 4
RECIPROCAL = [(2 * 95846 + (32 + f)) // (2 * (32 + f)) for f in range(32)]
GAIN_MAX = 1023

QUAL_EN = 0
LEN_LSB, LEN_W = 4, 10
DET_BLOCKS_LSB, DET_BLOCKS_W = 14, 2
ACQ_LEN_LSB, ACQ_LEN_W = 16, 8
PRE_AMP_LSB, PRE_AMP_W = 24, 8


@dataclass
class PreambleConfig:
    enabled: bool
    length: int
    blocks: int
    acq_len: int
    pre_amp: int

    @classmethod
    def from_register(cls, value):
        return cls(bool(value >> QUAL_EN & 1), field(value, LEN_LSB, LEN_W),
                   field(value, DET_BLOCKS_LSB, DET_BLOCKS_W) + 1,
                   field(value, ACQ_LEN_LSB, ACQ_LEN_W), field(value, PRE_AMP_LSB, PRE_AMP_W))


def tone_sector(i, q):
    """Sector s of 22.5 degrees of atan2(I, Q) from the chapter's rule."""
    ai, aq = abs(i), abs(q)
    b = int(256 * ai > 51 * aq) + int(256 * ai > 171 * aq) + int(171 * ai >= 256 * aq) \
        + int(51 * ai >= 256 * aq)
    if i >= 0 and q >= 0:
        return b
    if i >= 0:
        return 8 - b
    if q < 0:
        return 8 + b
    return (16 - b) % 16


def zero_phase(i, q, period):
    """(step in 2^-21 samples, pattern position m) of a measured block. The
    step only delays the strobes, by 0 to 3 quarters of a bit."""
    s = tone_sector(i, q)
    k = (18 - s) % 4
    m = ((s + k - 2) >> 2) % 4
    return (k * period) >> 2, m


def zero_gain(magnitude, gain, pre_amp):
    """Fine gain of the zero-gain start."""
    e = magnitude.bit_length() - 1
    f = ((magnitude << 5) >> e) - 32
    return min(GAIN_MAX, (gain * pre_amp * RECIPROCAL[f]) >> (e + 8))


def block_sums(block):
    i = sum(x for j, x in enumerate(block) if j % 4 == 0) \
        - sum(x for j, x in enumerate(block) if j % 4 == 2)
    q = sum(x for j, x in enumerate(block) if j % 4 == 1) \
        - sum(x for j, x in enumerate(block) if j % 4 == 3)
    energy = sum(abs(x) for x in block)
    big, small = max(abs(i), abs(q)), min(abs(i), abs(q))
    return i, q, energy, big + ((3 * small) >> 3)


def preamble_value(n, m):
    return 1 if (n + m) % 4 in (0, 1) else -1


@dataclass
class QualifierOutput:
    """What one interpolant makes the qualifier send in the next cycle."""

    detection: tuple = None
    terr: tuple = None
    gerr: int = None
    mark_after: bool = False


@dataclass
class QualifierTrack:
    state: str = OFF
    block: list = dataclass_field(default_factory=list)
    block_flags: int = 0
    row: int = 0
    sector: int = 0
    n: int = 0
    m: int = 0
    previous: tuple = None
    detect_n: int = 0
    mark_n: int = None
    marked: bool = False
    vga_seen: int = None
    moved: bool = False

    def arm(self):
        self.__init__()
        self.state = SEARCH

    def off(self):
        self.__init__()

    def watch_vga(self, vga, arming):
        """VGA code of one visit in SEARCH; a change from the previous visit
        marks the search as moved."""
        if self.state != SEARCH:
            return
        if not arming and self.vga_seen is not None and vga != self.vga_seen:
            self.moved = True
        self.vga_seen = vga

    def interpolant(self, x, flags, config):
        """One valid interpolant of the track. Returns a QualifierOutput,
        whose detection (I, Q, M) the caller turns into the step and the
        gain with T and g0 of the cycle in which they are read."""
        out = QualifierOutput()
        if self.state == OFF:
            return out
        if self.state == SEARCH:
            self.block.append(x)
            self.block_flags |= flags
            if len(self.block) < BLOCK:
                return out
            i, q, energy, magnitude = block_sums(self.block)
            qualifies = (2 * magnitude >= energy and magnitude >= 2 * config.pre_amp
                         and magnitude > 0 and not self.block_flags & FLAG_FREEZE)
            self.block = []
            self.block_flags = 0
            if not qualifies:
                self.row = 0
                return out
            # a row keeps its phase: a jump of more than one sector starts a
            # new row with this block
            sector = tone_sector(i, q)
            if self.row and (sector - self.sector) % 16 not in (15, 0, 1):
                self.row = 0
            self.sector = sector
            self.row += 1
            if self.row < config.blocks:
                return out
            _, self.m = zero_phase(i, q, 0)
            out.detection = (i, q, magnitude)
            self.state = ACQ
            self.n = BLOCK * config.blocks - 1
            self.detect_n = self.n
            # after a VGA step in the search the tone may have started long
            # before the first qualifying block, so the mark follows the step
            if self.moved:
                self.mark_n = BLOCK * config.blocks + SKIP_AFTER_STEP
            else:
                self.mark_n = max(config.length - 32, BLOCK * config.blocks + SKIP_AFTER_STEP)
            self.previous = (x, flags)
            out.mark_after = self.n == self.mark_n - 1
            return out

        self.n += 1
        n = self.n
        if self.state == ACQ:
            lock_n = self.detect_n + 1 + 4 * config.acq_len
            if n >= lock_n:
                self.state = LOCK
            elif n >= self.detect_n + 1 + SKIP_AFTER_STEP:
                d_now, d_before = preamble_value(n, self.m), preamble_value(n - 1, self.m)
                x_before, flags_before = self.previous
                terr = d_before * x - d_now * x_before
                frozen = bool((flags | flags_before) & FLAG_FREEZE)
                out.terr = (terr, frozen)
                if not flags & FLAG_FREEZE:
                    out.gerr = d_now * x - config.pre_amp
        self.previous = (x, flags)
        if self.mark_n is not None and not self.marked and n == self.mark_n - 1:
            out.mark_after = True
        if self.mark_n is not None and n >= self.mark_n:
            self.marked = True
        return out
