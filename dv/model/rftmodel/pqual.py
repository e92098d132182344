"""Preamble qualifier per the preamble qualifier chapter."""

from dataclasses import dataclass, field as dataclass_field

from .fe import FLAG_FREEZE
from .fixed import field

OFF = "off"
SEARCH = "search"
ACQ = "acq"
LOCK = "lock"

BLOCK = 16
# The block that finds the tone holds 3/16 to 5/16 of its energy in its first
# four interpolants, and no magnitude above 9/64 of it.
HEAD = 4
HEAD_LOW, HEAD_HIGH, HEAD_SHARE_DEN = 3, 5, 16
PEAK_NUM, PEAK_DEN = 9, 64
SKIP_AFTER_STEP = 4
END_TEST_DELAY = 16
END_LIMIT = 16
GAIN_HOLD = 3
# the coarse gear ends after two pulled-in blocks in a row
PULL_BLOCKS = 2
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


def quarter(value):
    """value / 4 rounded half to even."""
    return (value >> 2) + ((value >> 1) & 1 & (value | (value >> 2)))


def preamble_value(n, m):
    return 1 if (n + m) % 4 in (0, 1) else -1


@dataclass
class QualifierOutput:
    """What one interpolant makes the qualifier send in the next cycle."""

    detection: tuple = None
    terr: tuple = None
    gerr: int = None
    mark_after: bool = False
    miss: bool = False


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
    ended: bool = False
    marked: bool = False
    held: list = dataclass_field(default_factory=list)
    window_count: int = 0
    terr_sum: int = 0
    gerr_sum: int = 0
    sum_flags: int = 0
    pulled: int = 0
    fine: bool = False

    def arm(self):
        self.__init__()
        self.state = SEARCH

    def off(self):
        self.__init__()

    def close_block(self, out, window):
        """A search block that did not find the tone: it counts towards the
        search window, and the block whose count reaches WINDOW closes it."""
        self.window_count += 1
        if window and self.window_count >= window:
            out.miss = True
            self.window_count = 0
        return out

    def interpolant(self, x, flags, config, window=0):
        """One valid interpolant of the track. Returns a QualifierOutput,
        whose detection (I, Q, M) the caller turns into the step and the
        gain with T and g0 of the cycle in which they are read. window is
        PRE_SEARCH.WINDOW as the qualifier reads it for this interpolant."""
        out = QualifierOutput()
        if self.state == OFF:
            return out
        if self.state == SEARCH:
            self.block.append(x)
            self.block_flags |= flags
            if len(self.block) < BLOCK:
                return out
            i, q, energy, magnitude = block_sums(self.block)
            head = sum(abs(v) for v in self.block[:HEAD])
            peak = max(abs(v) for v in self.block)
            qualifies = (2 * magnitude >= energy and magnitude >= 2 * config.pre_amp
                         and magnitude > 0 and not self.block_flags & FLAG_FREEZE)
            self.block = []
            self.block_flags = 0
            if not qualifies:
                self.row = 0
                return self.close_block(out, window)
            # a row keeps its phase: a jump of more than one sector starts a
            # new row with this block
            sector = tone_sector(i, q)
            if self.row and (sector - self.sector) % 16 not in (15, 0, 1):
                self.row = 0
            self.sector = sector
            self.row += 1
            if self.row < config.blocks:
                return self.close_block(out, window)
            # the measured block must lie in the tone: with an uneven head the
            # row waits for the next block
            if not (HEAD_LOW * energy <= HEAD_SHARE_DEN * head <= HEAD_HIGH * energy
                    and PEAK_DEN * peak <= PEAK_NUM * energy):
                self.row -= 1
                return self.close_block(out, window)
            self.window_count = 0
            _, self.m = zero_phase(i, q, 0)
            out.detection = (i, q, magnitude)
            self.state = ACQ
            self.n = BLOCK * config.blocks - 1
            self.detect_n = self.n
            self.previous = (x, flags)
            return out

        self.n += 1
        n = self.n
        first_error = BLOCK * config.blocks + SKIP_AFTER_STEP
        on_limit = False
        if self.state == ACQ:
            # pull-in test on the quarter errors of the block that just
            # closed: timing within PRE_AMP / 2, gain within PRE_AMP / 4
            if n % BLOCK == 0 and n >= first_error:
                pulled_in = (not self.sum_flags & FLAG_FREEZE
                             and abs(self.terr_sum) <= config.pre_amp >> 1
                             and abs(self.gerr_sum) <= config.pre_amp >> 2)
                self.pulled = min(self.pulled + 1, PULL_BLOCKS) if pulled_in else 0
                self.fine = self.fine or self.pulled == PULL_BLOCKS
                self.terr_sum = 0
                self.gerr_sum = 0
                self.sum_flags = 0
            d_now = preamble_value(n, self.m)
            # the tone's end: an unflagged sample far below the preamble
            # level, or the limit after the longest possible preamble
            gone = (n >= first_error + END_TEST_DELAY and not flags & FLAG_FREEZE
                    and d_now * x < config.pre_amp >> 2)
            on_limit = not gone and n >= config.length + END_LIMIT
            if gone or on_limit:
                self.state = LOCK
                self.ended = True
                # the last preamble samples carry the sync mark's
                # intersymbol interference, so their gain errors go
                self.held = []
            elif n >= first_error:
                d_before = preamble_value(n - 1, self.m)
                x_before, flags_before = self.previous
                terr = d_before * x - d_now * x_before
                terr_quarter = quarter(terr)
                fine = self.fine or n >= BLOCK * config.blocks + 4 * config.acq_len
                if fine:
                    terr = terr_quarter
                frozen = bool((flags | flags_before) & FLAG_FREEZE)
                out.terr = (terr, frozen)
                # the gain error of n leaves with interpolant n + 3
                if self.held and self.held[0][0] == n - GAIN_HOLD:
                    out.gerr = self.held.pop(0)[1]
                gerr = d_now * x - config.pre_amp
                gerr_quarter = quarter(gerr)
                self.terr_sum += terr_quarter
                self.gerr_sum += gerr_quarter
                self.sum_flags |= flags
                if not flags & FLAG_FREEZE:
                    self.held.append((n, gerr_quarter if fine else gerr))
                self.held = [item for item in self.held if item[0] > n - GAIN_HOLD]
        self.previous = (x, flags)

        # FLAG_PRE on the interpolant after the fourth bit past the preamble
        if self.ended and not self.marked and \
                (on_limit or (n + self.m) % 4 == (config.length + 3) % 4):
            out.mark_after = True
            self.marked = True
        return out
