"""Framing and segments per the framing and segment buffer chapters."""

from dataclasses import dataclass, field as dataclass_field

from . import regmap
from .fe import FLAG_ERASE, FLAG_SLIP
from .fixed import field

FLAG_PRE = 8
PRE_MARK_COUNT = 5
PRE_QUAL_EN = 1

LATENCY = 3
ARM_STAGE = 2
CW_BITS = 64
RESYNC_UNSYNC_WINDOW = 31

PAR_OK = 0
PAR_FAIL = 1
PAR_CORRECTED = 2
PAR_NONE = 3

SEG_SYNC = 1
SEG_RESYNC = 2
SEG_UNSYNC = 4

EVT_SYNC_FOUND = 5
EVT_SYNC_MISS = 6
EVT_RESYNC_FOUND = 7
EVT_RESYNC_MISS = 8
EVT_LOSS_OF_SYNC = 9
EVT_PARITY_FAIL = 10

IDLE = "idle"
SEARCH = "search"
TRAIN = "train"
DATA = "data"
MARK = "mark"
TAIL = "tail"


def mark_length(value):
    length = field(value, 0, 6)
    return 32 if length == 0 or length > 32 else length


def mark_matches(history, count, pattern, cfg):
    """history holds the decisions, newest last. Returns (match, length)."""
    length = mark_length(cfg)
    if count < length:
        return False, length
    differ = 0
    for index in range(length):
        differ += history[-1 - index] != ((pattern >> index) & 1)
    return differ <= field(cfg, 8, 6), length


@dataclass
class CodewordBit:
    row: int
    bitpos: int
    bit: int
    rel: int
    flags: int
    seg_flags: int
    parity: int
    # flags carried in from mark, training and preamble decisions
    carried: int = 0


@dataclass
class FramingTrack:
    """Per-track framing state, fed one slot at a time."""

    mode: str = IDLE
    found: bool = False
    loss: bool = False
    row: int = 0
    bitpos: int = 0
    count: int = 0
    since_slip: int = 0
    misses: int = 0
    carry: int = 0
    resync_row: bool = False
    history: list = dataclass_field(default_factory=list)
    parity: int = 0
    position: int = 0
    mark_end: int = None
    mark_row: int = None
    searching: bool = False
    tail_slots: int = 0
    wait_pre: bool = False

    def arm(self, wait_pre=False):
        """wait_pre: the qualifier is on, so the sync window cannot close
        before the FLAG_PRE decision."""
        self.mode = SEARCH
        self.wait_pre = wait_pre
        self.found = False
        self.loss = False
        self.count = 0
        self.since_slip = 0
        self.misses = 0
        self.carry = 0
        self.resync_row = False
        self.history = []
        self.mark_end = None
        self.searching = False

    def idle(self):
        self.__init__()

    def slot(self, decision, regs):
        """One slot of the track. decision is (bit, rel, flags) or None.

        regs(offset) gives the registers of the slot. Returns (words, events).
        """
        if self.mode == TAIL:
            self.tail_slots += 1
            if self.tail_slots > 2:
                self.mode = IDLE
        if decision is None or self.mode in (IDLE, TAIL):
            return [], []
        bit, rel, flags = decision
        self.history = (self.history + [bit])[-32:]
        self.since_slip = 0 if flags & FLAG_SLIP else self.since_slip + 1
        if flags & FLAG_SLIP and self.mode != SEARCH:
            self.found = False
        events = []
        words = []
        if self.mode == SEARCH:
            # the preamble mark sits on mark bit 4, so the count restarts at
            # 5 as if the last preamble bit had been decision 0
            if flags & FLAG_PRE:
                self.since_slip = 0 if flags & FLAG_SLIP else PRE_MARK_COUNT
            self._search(regs, events, bool(flags & FLAG_PRE))
            return words, events
        self.position += 1
        num_cw = field(regs(regmap.SECTOR_CFG), 0, 12)
        resync_cfg = regs(regmap.RESYNC_CFG)
        every = field(resync_cfg, 16, 4)

        if self.mark_end is not None:
            width = min(field(resync_cfg, 20, 12), RESYNC_UNSYNC_WINDOW) if self.found \
                else RESYNC_UNSYNC_WINDOW
            low = self.mark_end - width
            if low <= self.position <= self.mark_end + width:
                match, _ = mark_matches(self.history, self.since_slip,
                                        regs(regmap.RESYNC_PATTERN), resync_cfg)
                if match:
                    self.carry |= flags
                    events.append(EVT_RESYNC_FOUND)
                    if not self.found or self.position != self.mark_end:
                        self.resync_row = True
                    self.found = True
                    self.loss = False
                    self.misses = 0
                    self.row = self.mark_row
                    self.bitpos = 0
                    self.mode = DATA
                    self.mark_end = None
                    return words, events
                if self.position == self.mark_end + width:
                    events.append(EVT_RESYNC_MISS)
                    self.misses += 1
                    limit = field(regs(regmap.SECTOR_CFG2), 0, 4)
                    if limit and self.misses == limit:
                        events.append(EVT_LOSS_OF_SYNC)
                        self.loss = True
                        self.found = False
                    self.mark_end = None

        if self.mode == TRAIN:
            self.carry |= flags
            self.count += 1
            if self.count >= field(regs(regmap.SECTOR_CFG), 16, 12):
                self._start_rows(num_cw)
            return words, events
        if self.mode == MARK:
            self.carry |= flags
            self.count += 1
            if self.count >= mark_length(resync_cfg):
                self.mode = DATA
            return words, events

        # codeword bit
        seg_flags = SEG_SYNC if self.found else SEG_UNSYNC
        if self.resync_row:
            seg_flags |= SEG_RESYNC
        self.parity = bit if self.bitpos == 0 else self.parity ^ bit
        parity = PAR_NONE
        if self.bitpos == CW_BITS - 1 and self.found:
            parity = PAR_FAIL if self.parity else PAR_OK
            if parity == PAR_FAIL:
                events.append(EVT_PARITY_FAIL)
        words.append(CodewordBit(self.row, self.bitpos, bit, rel, flags | self.carry,
                                 seg_flags, parity, self.carry & ~flags))
        self.carry = 0
        self.bitpos += 1
        if self.bitpos == CW_BITS:
            self.bitpos = 0
            self.row += 1
            self.resync_row = False
            if self.row >= num_cw:
                self.mode = TAIL
                self.tail_slots = 0
            elif every and self.row % every == 0:
                self._enter_mark(resync_cfg)
        return words, events

    def _search(self, regs, events, preamble_end=False):
        self.count = PRE_MARK_COUNT if preamble_end else self.count + 1
        if preamble_end:
            self.wait_pre = False
        sync_cfg = regs(regmap.SYNC_CFG)
        match, _ = mark_matches(self.history, self.since_slip, regs(regmap.SYNC_PATTERN),
                                sync_cfg)
        window = field(sync_cfg, 20, 12)
        if match:
            events.append(EVT_SYNC_FOUND)
            self.found = True
        elif window and self.count == window and not self.wait_pre:
            events.append(EVT_SYNC_MISS)
            self.found = False
        else:
            return
        self.carry = 0
        self.position = 0
        self.count = 0
        self.row = 0
        self.bitpos = 0
        self.mode = TRAIN
        if field(regs(regmap.SECTOR_CFG), 16, 12) == 0:
            self._start_rows(field(regs(regmap.SECTOR_CFG), 0, 12))

    def _start_rows(self, num_cw):
        self.count = 0
        if num_cw == 0:
            self.mode = TAIL
            self.tail_slots = 0
        else:
            self.mode = DATA
            self.row = 0
            self.bitpos = 0

    def _enter_mark(self, resync_cfg):
        self.mode = MARK
        self.count = 0
        self.mark_row = self.row
        self.mark_end = self.position + mark_length(resync_cfg)

    @property
    def active(self):
        return self.mode in (TRAIN, DATA, MARK, TAIL)


@dataclass
class Segment:
    """One complete codeword of one track, as the segment buffer stores it."""

    row: int
    bits: list
    rels: list
    erase: int
    seg_flags: int
    parity: int

    @property
    def meta(self):
        return (self.seg_flags << 6) | (self.parity << 4) | self.erase


def segments(words):
    """Complete segments of one track's framing words (cycle, CodewordBit),
    in order, as (cycle of the last word, Segment)."""
    out = []
    current = []
    for cycle, word in words:
        if word.bitpos == 0:
            current = []
        if current is not None and word.bitpos == len(current):
            current.append(word)
        else:
            current = None
        if current is not None and len(current) == CW_BITS:
            last = current[-1]
            erase = 0
            for quarter in range(4):
                if any(item.flags & FLAG_ERASE for item in current[16 * quarter:16 * quarter + 16]):
                    erase |= 1 << quarter
            if last.seg_flags & SEG_UNSYNC:
                erase = 0xF
            out.append((cycle, Segment(last.row, [item.bit for item in current],
                                       [item.rel for item in current], erase,
                                       last.seg_flags, last.parity)))
            current = None
    return out


class Framing:
    """Cycle model of rft_frm for one lane, fed with the detector's words.

    arm_cycles(slot) lists the cycles of the track's SECTOR_ARM pulses and
    miss_cycles(slot) those of the qualifier's ``pqual_miss``. Returns, per
    slot, the framing words as (cycle, CodewordBit) and the events as
    (cycle, code).
    """

    def __init__(self, tracks_per_lane, track_regs, arm_cycles, miss_cycles=None):
        self.tracks_per_lane = tracks_per_lane
        self.track_regs = track_regs
        self.arm_cycles = arm_cycles
        self.miss_cycles = miss_cycles or (lambda slot: [])
        self.decisions = {}

    def run(self, sova_words):
        tracks = {slot: FramingTrack() for slot in range(self.tracks_per_lane)}
        arms = {slot: sorted(self.arm_cycles(slot)) for slot in range(self.tracks_per_lane)}
        misses = {slot: sorted(self.miss_cycles(slot)) for slot in range(self.tracks_per_lane)}
        miss_pending = {slot: False for slot in range(self.tracks_per_lane)}
        enabled_before = {slot: False for slot in range(self.tracks_per_lane)}
        words = {slot: [] for slot in range(self.tracks_per_lane)}
        events = {slot: [] for slot in range(self.tracks_per_lane)}
        # every decision that leaves with a framing word, for the post-processor
        self.decisions = {slot: [] for slot in range(self.tracks_per_lane)}
        for word in sova_words:
            slot = word.slot
            if slot >= self.tracks_per_lane:
                continue
            regs = self.track_regs(slot)
            decide = word.cycle + ARM_STAGE
            out_cycle = word.cycle + LATENCY
            enabled = bool((regs.value(regmap.TRK_CTRL, decide) >> regmap.CTRL_ENABLE) & 1)
            armed = False
            while arms[slot] and arms[slot][0] < decide:
                arms[slot].pop(0)
                armed = True
            while misses[slot] and misses[slot][0] < decide:
                misses[slot].pop(0)
                miss_pending[slot] = True
            if not enabled:
                tracks[slot].idle()
                enabled_before[slot] = False
                miss_pending[slot] = False
                self.decisions[slot].append((out_cycle, None, None, None))
                continue
            found, raised = [], []
            if armed or not enabled_before[slot]:
                tracks[slot].arm(bool(regs.value(regmap.PRE_CFG, decide) & PRE_QUAL_EN))
                enabled_before[slot] = True
            else:
                decision = None
                if word.valid:
                    bit, rel, _ = word.value
                    decision = (bit, rel, word.flags)
                found, raised = tracks[slot].slot(
                    decision, lambda offset, at=word.cycle: regs.value(offset, at))
                if word.valid:
                    self.decisions[slot].append((out_cycle, word.value[0], word.value[2],
                                                 found[0] if found else None))

            # a search window's miss leaves with any word of the track, except
            # one that raises a sync event of its own, which keeps it a frame
            if miss_pending[slot] and EVT_SYNC_FOUND not in raised and EVT_SYNC_MISS not in raised:
                raised = raised + [EVT_SYNC_MISS]
                miss_pending[slot] = False
            words[slot].extend((out_cycle, item) for item in found)
            events[slot].extend((out_cycle, code) for code in raised)
        return words, events
