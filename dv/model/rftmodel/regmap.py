"""Register map of the block and a replay of APB writes into per-track images."""

import os
import re
from bisect import bisect_right

BLOCK_LSB = 14
BLOCK_GLOBAL = 8
TRACK_LSB = 12
OFFSET_MASK = 0xFFF

# per-track registers
TRK_CTRL = 0x000
TRK_BIT_PERIOD = 0x004
TRK_START_PHASE = 0x008
TRK_PHASE_STEP = 0x00C
TRK_STATUS = 0x010
TRK_IRQ_STATUS = 0x014
TRK_IRQ_ENABLE = 0x018
FE_DC = 0x020
FE_ASYM = 0x024
FE_TA = 0x028
FE_DROPOUT = 0x02C
AGC_CFG = 0x030
AGC_LOOP = 0x034
ITR_LOOP = 0x038
ITR_SLIP = 0x03C
EQ_CFG = 0x040
DET_CFG = 0x044
DET_TARGET = 0x048
STAT_CFG = 0x04C
SYNC_PATTERN = 0x050
SYNC_CFG = 0x054
RESYNC_PATTERN = 0x058
RESYNC_CFG = 0x05C
SECTOR_CFG = 0x060
SECTOR_CFG2 = 0x064
PRE_CFG = 0x068
WR_CFG = 0x06C
WR_PERIOD = 0x070
TRK_LOOP_FREQ = 0x074
TRK_LOOP_GAIN = 0x078
PRE_SEARCH = 0x07C
COUNT_BASE = 0x080
NUM_COUNTS = 16
FIR_COEF_BASE = 0x100
DET_STAGE_P1 = 0x200
DET_STAGE_P2 = 0x204
DET_STAGE_ADD = 0x208
DET_STAGE_WEIGHT = 0x20C
DET_STAGE_TB0 = 0x210
DET_STAGE_TB1 = 0x214
DET_COMMIT = 0x218
DET_CTX_BASE = 0x300
DET_TB_BASE = 0x400

# TRK_CTRL fields
CTRL_ENABLE = 0
CTRL_EUCLID = 1
CTRL_ADAPT_HOLD = 2
CTRL_DC_LOOP_EN = 3
CTRL_WRITE_EN = 4
CTRL_CTX_RESET = 8
CTRL_PHASE_LOAD = 9
CTRL_SECTOR_ARM = 10
CTRL_PULSES = (CTRL_CTX_RESET, CTRL_PHASE_LOAD, CTRL_SECTOR_ARM)
# cycles for which a cleared ENABLE is applied at least
ENABLE_LOW_MIN = 32

# TRK_STATUS fields
STATUS_ENABLED = 0
STATUS_POS_FOUND = 1
STATUS_FLYWHEEL = 2
STATUS_LOSS_OF_SYNC = 3
STATUS_IN_SECTOR = 4
STATUS_TA_ACTIVE = 5
STATUS_DROPOUT_ACTIVE = 6
STATUS_ACQUIRING = 7
STATUS_LOCKED = 8
STATUS_TONE_MISS = 9
STATUS_ROW_LSB = 16
STATUS_ROW_W = 12

# PRE_SEARCH fields
PRE_SEARCH_WINDOW_LSB = 0
PRE_SEARCH_WINDOW_W = 12

BIT_PERIOD_MIN = 0x2028F6
BIT_PERIOD_MAX = 0xA00000
MAIN_TAP_RESET = 0x100

TRACK_RESET = {
    TRK_CTRL: 0x0,
    TRK_BIT_PERIOD: 0x400000,
    TRK_START_PHASE: 0x0,
    TRK_IRQ_ENABLE: 0x0,
    FE_DC: 0x6A00,
    FE_ASYM: 0x0,
    FE_TA: 0x42030,
    FE_DROPOUT: 0x42008,
    AGC_CFG: 0x800100,
    AGC_LOOP: 0x0,
    ITR_LOOP: 0x0,
    ITR_SLIP: 0x0,
    EQ_CFG: 0x0,
    DET_CFG: 0x580,
    DET_TARGET: 0x20,
    STAT_CFG: 0x0,
    SYNC_PATTERN: 0x0,
    SYNC_CFG: 0x20,
    RESYNC_PATTERN: 0x0,
    RESYNC_CFG: 0x20,
    SECTOR_CFG: 0x0,
    SECTOR_CFG2: 0x4,
    PRE_CFG: 0x0,
    WR_CFG: 0x0,
    WR_PERIOD: 0x0,
    PRE_SEARCH: 0x0,
    DET_STAGE_P1: 0x0,
    DET_STAGE_P2: 0x0,
    DET_STAGE_ADD: 0x0,
    DET_STAGE_WEIGHT: 0x0,
    DET_STAGE_TB0: 0x0,
    DET_STAGE_TB1: 0x0,
}

# The loop, statistics, preamble and write registers take their reset values
# from the register header, where each unit owner sets them
HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl",
                      "include", "rft_regmap.vh")


def header_resets(path=HEADER):
    """RESET_<NAME> values of the header, by register name."""
    values = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = re.match(r"\s*localparam\s*\[31:0\]\s*RESET_(\w+)\s*=\s*32'h([0-9A-Fa-f_]+)",
                             line)
            if match:
                values[match.group(1)] = int(match.group(2).replace("_", ""), 16)
    return values


for _name, _value in header_resets().items():
    if _name in globals() and globals()[_name] in TRACK_RESET:
        TRACK_RESET[globals()[_name]] = _value

# write-only and read-only registers of a track
TRACK_WRITE_ONLY = {TRK_PHASE_STEP, DET_COMMIT}
TRACK_READ_ONLY = {TRK_STATUS, TRK_LOOP_FREQ, TRK_LOOP_GAIN}

# global registers
GLB_ID = 0x000
GLB_CONFIG = 0x004
GLB_OUT_CFG = 0x008
GLB_IRQ_SUMMARY = 0x00C
GLB_IRQ_STATUS = 0x010
GLB_IRQ_ENABLE = 0x014
GLB_OVERFLOW_COUNT = 0x018
GLB_PPP_CFG = 0x020
GLB_PPP_EVENT_BASE = 0x040
NUM_PPP_EVENTS = 8

GLOBAL_RESET = {
    GLB_OUT_CFG: 0x40,
    GLB_IRQ_ENABLE: 0x0,
    GLB_PPP_CFG: 0x0,
}
GLOBAL_READ_ONLY = {GLB_ID, GLB_CONFIG, GLB_IRQ_SUMMARY}
GLOBAL_OTHER = {GLB_IRQ_STATUS, GLB_OVERFLOW_COUNT}


def is_track_register(offset, fir_taps):
    if offset in TRACK_RESET or offset in TRACK_WRITE_ONLY or offset in TRACK_READ_ONLY:
        return True
    if offset == TRK_IRQ_STATUS:
        return True
    if COUNT_BASE <= offset < COUNT_BASE + 4 * NUM_COUNTS:
        return True
    if FIR_COEF_BASE <= offset < FIR_COEF_BASE + 4 * fir_taps:
        return True
    if DET_CTX_BASE <= offset < DET_CTX_BASE + 16 * 16:
        return True
    return DET_TB_BASE <= offset < DET_TB_BASE + 4 * 32


def is_global_register(offset):
    if offset in GLOBAL_RESET or offset in GLOBAL_READ_ONLY or offset in GLOBAL_OTHER:
        return True
    return GLB_PPP_EVENT_BASE <= offset < GLB_PPP_EVENT_BASE + 4 * NUM_PPP_EVENTS


def track_reset_values(fir_taps):
    values = dict(TRACK_RESET)
    for tap in range(fir_taps):
        values[FIR_COEF_BASE + 4 * tap] = MAIN_TAP_RESET if tap == fir_taps // 2 else 0
    return values


class TrackRegisters:
    """Timed image of one track's writable registers.

    A write logged at cycle w is seen by a unit that samples the register in
    cycle w or later. command_writes(key) lists the cycles and data of the
    command writes (the TRK_CTRL pulse bits, TRK_PHASE_STEP, DET_COMMIT).

    TRK_CTRL holds the value as applied: a write that clears an applied
    ENABLE keeps it low for ENABLE_LOW_MIN cycles, a write that sets it again
    earlier takes effect at the end of that phase, and a clear within the
    phase does not extend it.
    """

    def __init__(self, fir_taps):
        self.reset = track_reset_values(fir_taps)
        self.history = {offset: ([], []) for offset in self.reset}
        self.commands = {}
        self.enable_written = bool((self.reset[TRK_CTRL] >> CTRL_ENABLE) & 1)
        self.enable_low_until = None

    def write(self, cycle, offset, data):
        if offset == TRK_CTRL:
            for bit in CTRL_PULSES:
                if (data >> bit) & 1:
                    self.commands.setdefault(bit, []).append((cycle, data))
            data &= ~sum(1 << bit for bit in CTRL_PULSES)
            self._write_control(cycle, data)
            return
        if offset in TRACK_WRITE_ONLY:
            self.commands.setdefault(offset, []).append((cycle, data))
            return
        if offset in self.history:
            cycles, values = self.history[offset]
            cycles.append(cycle)
            values.append(data)

    def _write_control(self, cycle, data):
        cycles, values = self.history[TRK_CTRL]
        # a set of ENABLE still waiting for the end of a low phase is
        # overtaken by this write
        while cycles and cycles[-1] > cycle:
            cycles.pop()
            values.pop()
        enable = bool((data >> CTRL_ENABLE) & 1)
        if enable and self.enable_low_until is not None and cycle < self.enable_low_until:
            cycles.extend((cycle, self.enable_low_until))
            values.extend((data & ~(1 << CTRL_ENABLE), data))
        else:
            cycles.append(cycle)
            values.append(data)
        applied = self.enable_low_until is None or cycle >= self.enable_low_until
        if self.enable_written and applied and not enable:
            self.enable_low_until = cycle + ENABLE_LOW_MIN
        self.enable_written = enable

    def value(self, offset, cycle):
        cycles, values = self.history[offset]
        index = bisect_right(cycles, cycle)
        return values[index - 1] if index else self.reset[offset]

    def changes(self, offset):
        """List of (cycle, value) writes of one register."""
        cycles, values = self.history[offset]
        return list(zip(cycles, values))

    def command_writes(self, key):
        return list(self.commands.get(key, []))


class RegisterReplay:
    """Replays the APB writes of regs.txt with the specification's refusals."""

    def __init__(self, num_lanes, tracks_per_lane, fir_taps, writes=()):
        self.num_lanes = num_lanes
        self.tracks_per_lane = tracks_per_lane
        self.fir_taps = fir_taps
        self.tracks = {(lane, slot): TrackRegisters(fir_taps)
                       for lane in range(num_lanes) for slot in range(tracks_per_lane)}
        self.global_writes = []
        self._global_history = {}
        self.refused = []
        for cycle, addr, data in writes:
            self.write(cycle, addr, data)

    def write(self, cycle, addr, data):
        block = (addr >> BLOCK_LSB) & 0xF
        slot = (addr >> TRACK_LSB) & 0x3
        offset = addr & OFFSET_MASK
        if addr & 0x3:
            self.refused.append((cycle, addr, data, "misaligned"))
            return False
        if block == BLOCK_GLOBAL:
            # The track field of a global address is not checked, see doc/model.rst.
            if not is_global_register(offset):
                self.refused.append((cycle, addr, data, "no such global register"))
                return False
            if offset not in GLOBAL_READ_ONLY:
                self.global_writes.append((cycle, offset, data))
                cycles, values = self._global_history.setdefault(offset, ([], []))
                cycles.append(cycle)
                values.append(data)
            return True
        if block >= self.num_lanes:
            self.refused.append((cycle, addr, data, "no such lane"))
            return False
        if slot >= self.tracks_per_lane:
            self.refused.append((cycle, addr, data, "no such track"))
            return False
        if not is_track_register(offset, self.fir_taps):
            self.refused.append((cycle, addr, data, "no such register"))
            return False
        if offset == TRK_BIT_PERIOD:
            period = data & 0xFFFFFF
            if not BIT_PERIOD_MIN <= period <= BIT_PERIOD_MAX:
                self.refused.append((cycle, addr, data, "bit period out of range"))
                return False
        self.tracks[(block, slot)].write(cycle, offset, data)
        return True

    def track(self, lane, slot):
        return self.tracks[(lane, slot)]

    def global_value(self, offset, cycle):
        """Value of a writable global register as the units see it in a cycle."""
        cycles, values = self._global_history.get(offset, ([], []))
        index = bisect_right(cycles, cycle)
        return values[index - 1] if index else GLOBAL_RESET.get(offset, 0)
