"""Write formatter per the write formatter chapter: sector layout, payload
from the byte stream, bit-cell ticks, precompensation, gate and underrun."""

from dataclasses import dataclass, field as dataclass_field

from . import regmap
from .fixed import field
from .frm import mark_length

ONE_FRAME = 1 << 21
PRE_WORD = 0b1100
TRAIN_SEED = 0x7F
EVT_UNDERRUN = 14

FIXED = "fixed"
PAYLOAD = "payload"
PARITY = "parity"


def tone_bit(index):
    return (PRE_WORD >> (3 - index % 4)) & 1


def train_bits(length):
    lfsr = TRAIN_SEED
    bits = []
    for _ in range(length):
        bits.append((lfsr >> 6) & 1)
        lfsr = ((lfsr << 1) & 0x7F) | (((lfsr >> 6) ^ (lfsr >> 5)) & 1)
    return bits


@dataclass
class Layout:
    pre_len: int
    sync_pattern: int
    sync_len: int
    train_len: int
    codewords: int
    resync_pattern: int
    resync_len: int
    every: int
    post_len: int

    @classmethod
    def from_registers(cls, value):
        """value(offset) gives the track's registers."""
        wr_cfg = value(regmap.WR_CFG)
        sector = value(regmap.SECTOR_CFG)
        resync_cfg = value(regmap.RESYNC_CFG)
        return cls(field(wr_cfg, 16, 8), value(regmap.SYNC_PATTERN),
                   mark_length(value(regmap.SYNC_CFG)), field(sector, 16, 12),
                   field(sector, 0, 12), value(regmap.RESYNC_PATTERN),
                   mark_length(resync_cfg), field(resync_cfg, 16, 4), field(wr_cfg, 24, 6))

    def cells(self):
        """The sector's cells in order: (FIXED, bit), (PAYLOAD, row, index) or
        (PARITY, row)."""
        cells = [(FIXED, tone_bit(index)) for index in range(4 * self.pre_len)]
        cells += [(FIXED, (self.sync_pattern >> index) & 1)
                  for index in range(self.sync_len - 1, -1, -1)]
        cells += [(FIXED, bit) for bit in train_bits(self.train_len)]
        for row in range(self.codewords):
            if self.every and row > 0 and row % self.every == 0:
                cells += [(FIXED, (self.resync_pattern >> index) & 1)
                          for index in range(self.resync_len - 1, -1, -1)]
            cells += [(PAYLOAD, row, index) for index in range(63)]
            cells.append((PARITY, row))
        self.postamble_start = len(cells)
        cells += [(FIXED, tone_bit(index)) for index in range(4 * self.post_len)]
        return cells


def sector_length(layout):
    """N of the chapter's formula."""
    marks = (layout.codewords - 1) // layout.every if layout.every and layout.codewords else 0
    return (4 * layout.pre_len + layout.sync_len + layout.train_len + 64 * layout.codewords
            + layout.resync_len * marks + 4 * layout.post_len)


def precomp_codes(bits, wr_cfg):
    """Code of every cell of an NRZ sequence, with x(-1) = x(-2) = 0 and
    x(N) = x(N - 1)."""
    padded = [0, 0] + list(bits) + [bits[-1] if bits else 0]

    def transition(n):
        return padded[n + 2] ^ padded[n + 1]

    codes = []
    for n in range(len(bits)):
        if not transition(n):
            codes.append(0)
            continue
        entry = 2 * transition(n - 1) + transition(n + 1)
        codes.append(field(wr_cfg, 3 * entry, 3))
    return codes


def tick_frame(n, period):
    """Frame of tick n, counted from the start frame."""
    period = max(period, ONE_FRAME)
    return -(-(n + 1) * period // ONE_FRAME)


def format_sector(layout, stream_bits, underrun_at=None):
    """Channel bits of a sector from a list of stream bits, with no timing.

    underrun_at maps a codeword row to the payload index at which the
    stream ran dry. Returns (bits, rows that underran)."""
    underrun_at = underrun_at or {}
    bits = []
    used = 0
    parity = 0
    padded = set()
    for cell in layout.cells():
        if cell[0] == FIXED:
            bits.append(cell[1])
            continue
        if cell[0] == PARITY:
            bits.append(parity)
            parity = 0
            continue
        _, row, index = cell
        if index >= underrun_at.get(row, 64) or used >= len(stream_bits):
            padded.add(row)
            bit = 0
        else:
            bit = stream_bits[used]
            used += 1
        parity ^= bit
        bits.append(bit)
    return bits, sorted(padded)


def stream_bits(data):
    return [(byte >> index) & 1 for byte in data for index in range(8)]


@dataclass
class WriteTrack:
    """One track of the formatter, stepped once per frame at its head cycle."""

    writing: bool = False
    cells: list = None
    layout: Layout = None
    acc: int = 0
    ticks: int = 0
    bits: list = dataclass_field(default_factory=list)
    buffer: list = dataclass_field(default_factory=list)
    pending: list = dataclass_field(default_factory=list)
    last_taken: bool = False
    padding: bool = False
    parity: int = 0
    gate: bool = False
    wr_cfg: int = 0

    def start(self, regs):
        self.layout = Layout.from_registers(regs)
        self.cells = self.layout.cells()
        self.wr_cfg = regs(regmap.WR_CFG)
        self.writing = True
        self.acc = 0
        self.ticks = 0
        self.bits = []
        self.last_taken = False
        self.padding = False
        self.parity = 0
        if self.buffer and self.buffer[0][1]:
            self.buffer.pop(0)

    def idle(self):
        self.writing = False
        self.buffer = []
        self.pending = []

    def ready(self):
        # The postamble counts as reached once the last parity bit is chosen
        reached_post = self.writing and len(self.bits) >= self.layout.postamble_start
        return (self.writing and not reached_post
                and len(self.buffer) + len(self.pending) <= 1 and not self.last_taken)

    def take(self, byte, last):
        self.pending.append([byte, 0])
        if last:
            self.last_taken = True

    def frame(self, period):
        """Tick of one frame after the start frame. Returns (cell sent as
        (nrz, code) or None, gate after, underrun raised)."""
        self.buffer += self.pending
        self.pending = []
        total = self.acc + ONE_FRAME
        if total < max(period, ONE_FRAME):
            self.acc = total
            return None, self.gate, False
        self.acc = total - max(period, ONE_FRAME)
        n = self.ticks
        self.ticks += 1
        underrun = False
        count = len(self.cells)
        if n < count:
            underrun = self._choose(self.cells[n])
        sent = None
        if 1 <= n <= count:
            cell = n - 1
            following = self.bits[cell + 1] if cell + 1 < count else self.bits[cell]
            before = self.bits[cell - 1] if cell >= 1 else 0
            earlier = self.bits[cell - 2] if cell >= 2 else 0
            now = self.bits[cell]
            code = 0
            if now != before:
                entry = 2 * (before ^ earlier) + (following ^ now)
                code = field(self.wr_cfg, 3 * entry, 3)
            sent = (now, code)
            self.gate = True
        if n == count + 1:
            self.gate = False
            self.writing = False
        return sent, self.gate, underrun

    def _choose(self, cell):
        if cell[0] == FIXED:
            self.bits.append(cell[1])
            return False
        if cell[0] == PARITY:
            self.bits.append(self.parity)
            self.parity = 0
            self.padding = False
            return False
        underrun = False
        if cell[2] == 0:
            self.padding = False
        if not self.padding and not self.buffer:
            self.padding = True
            underrun = True
        bit = 0
        if not self.padding:
            byte = self.buffer[0]
            bit = (byte[0] >> byte[1]) & 1
            byte[1] += 1
            if byte[1] == 8:
                self.buffer.pop(0)
        self.parity ^= bit
        self.bits.append(bit)
        return underrun


class Writer:
    """Cycle model of rft_wfmt for one lane.

    stream(slot) lists the slot's stream cycles as (cycle, tvalid, tready,
    byte, last) from the testbench's dump, of which the model reads tvalid,
    byte and last and predicts tready itself. Returns per slot the strobes
    as (cycle, nrz, code), the gate edges as (cycle, value), the UNDERRUN
    events as (cycle, code) and the predicted ready cycles.
    """

    def __init__(self, tracks_per_lane, track_regs, arm_cycles, slot_phase=0):
        self.tracks_per_lane = tracks_per_lane
        self.track_regs = track_regs
        self.arm_cycles = arm_cycles
        self.slot_phase = slot_phase

    def run(self, stream, first_cycle, last_cycle):
        results = {}
        for slot in range(self.tracks_per_lane):
            regs = self.track_regs(slot)
            offered = {row[0]: row for row in stream(slot) if row[1]}
            arms = sorted(self.arm_cycles(slot))
            strobes, gates, events, ready = [], [], [], []
            track = WriteTrack()
            frame = None
            was_enabled = False
            # head cycle: the bus slot of the track is the next cycle
            head = first_cycle + ((slot - 1 - (first_cycle - self.slot_phase)) % 4)
            while head <= last_cycle:
                bus = head + 1
                enable = bool((regs.value(regmap.TRK_CTRL, head) >> regmap.CTRL_WRITE_EN) & 1)
                armed = False
                while arms and arms[0] <= head:
                    arms.pop(0)
                    armed = True
                gate_before = track.gate
                may_take = track.ready() and enable
                if not enable:
                    if track.writing or track.buffer or track.pending:
                        track.idle()
                    track.gate = False
                    frame = None
                elif (not was_enabled) or armed:
                    track.start(lambda offset, at=head: regs.value(offset, at))
                    track.gate = False
                    frame = 0
                elif track.writing and frame is not None:
                    frame += 1
                    # bits 7:0 of WR_PERIOD are not stored
                    period = field(regs.value(regmap.WR_PERIOD, head), 8, 16) << 8
                    sent, _, underrun = track.frame(period)
                    if sent is not None:
                        strobes.append((bus, sent[0], sent[1]))
                    if underrun:
                        events.append((bus, EVT_UNDERRUN))
                was_enabled = enable
                if may_take:
                    ready.append(head)
                    row = offered.get(head)
                    if row is not None:
                        track.take(row[3], row[4])
                if track.gate != gate_before:
                    gates.append((bus, int(track.gate)))
                head += 4
            results[slot] = (strobes, gates, events, ready)
        return results
