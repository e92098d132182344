"""Timing recovery: NCO, skip and stuff handling and the six-tap Farrow
interpolator, bit-exact per the timing recovery chapter."""

import os
import re
from dataclasses import dataclass, field as dataclass_field

from . import regmap
from .fe import FLAG_SLIP, Word
from .fixed import field, sat, sfield

ONE = 1 << 21
ACC_LIMIT = 8 * ONE - 1
ACC_FLOOR = -2 * ONE
FRAC_MASK = ONE - 1
MU_SHIFT = 9
LATENCY_FRAMES = 2
LATENCY = 8
SAMPLE_W = 10

# six taps x_-2 .. x_3 with the strobe between x_0 and x_1, and one more
# sample of history for a backlog entry
TAPS = 6
HISTORY = TAPS + 1
RESTART_ACC = 4 * ONE
# strobe time of a current-interval entry, in samples before the newest one
CURRENT_LAG = 3

PAIRS = 3
ORDERS = 4
COEF_FRAC = 12
V_SHIFT = 9
MU_FRAC = 12

CURRENT = "current"
PREVIOUS = "previous"
LOST = "lost"

# The coefficient table is the generated include of the chapter, read here
# like the register resets.
COEF_HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl",
                           "include", "rft_itr_coef.vh")


def read_coefficients(path=COEF_HEADER):
    """C[k][p] of the include, as integers in units of 2^-12."""
    table = [[None] * PAIRS for _ in range(ORDERS)]
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = re.match(r"\s*localparam\s+signed\s*\[[^]]*\]\s*ITR_C(\d)_(\d)\s*=\s*"
                             r"(-?)\s*\d+'sd(\d+)\s*;", line)
            if match:
                order, pair = int(match.group(1)), int(match.group(2))
                value = int(match.group(4))
                table[order][pair] = -value if match.group(3) else value
    if any(value is None for row in table for value in row):
        raise ValueError(f"{path}: the Farrow table is incomplete")
    return table


COEF = read_coefficients()


def farrow(taps, mu, coef=COEF):
    """Interpolant of taps (x_-2, .., x_3) at mu = m / 4096."""
    x = {index - 2: value for index, value in enumerate(taps)}
    even = [x[1 + p] + x[-p] for p in range(PAIRS)]
    odd = [x[1 + p] - x[-p] for p in range(PAIRS)]
    v = []
    for order in range(ORDERS):
        pairs = even if order % 2 == 0 else odd
        total = sum(coef[order][p] * pairs[p] for p in range(PAIRS))
        v.append((total + (1 << (V_SHIFT - 1))) >> V_SHIFT)
    d = mu - (1 << (MU_FRAC - 1))
    t2 = ((v[2] << MU_FRAC) + d * v[3] + (1 << (MU_FRAC - 1))) >> MU_FRAC
    t1 = ((v[1] << MU_FRAC) + d * t2 + (1 << (MU_FRAC - 1))) >> MU_FRAC
    return sat(((v[0] << MU_FRAC) + d * t1 + (1 << 14)) >> 15, SAMPLE_W)


def classify(q):
    whole = q >> 21
    if whole == -1:
        return CURRENT
    if whole == -2:
        return PREVIOUS
    return LOST


@dataclass
class TrackTiming:
    """Per-track state of the frame algorithm."""

    history: list = dataclass_field(default_factory=lambda: [0] * HISTORY)
    history_flags: list = dataclass_field(default_factory=lambda: [0] * HISTORY)
    acc: int = 0
    backlog: object = None
    carry: int = 0
    run: bool = False
    samples: int = 0
    strobe: int = None

    def restart(self, start):
        self.history = [0] * HISTORY
        self.history_flags = [0] * HISTORY
        self.acc = RESTART_ACC + start * 32
        self.backlog = None
        self.carry = 0
        self.samples = 0

    def frame(self, sample, flags, period, start, step, load, adjust=None, loop_slip=False):
        """One valid word of an enabled track.

        adjust, when given, replaces step * 128 as the phase adjustment in
        2^-21 samples (the timing loop's ADJ + p), and loop_slip reports a
        slip of the timing loop in this frame. Returns (output, slip):
        output is (y, flags) or None, and slip tells whether the frame
        raises EVT_SLIP.
        """
        if not self.run or load:
            self.restart(start)
        self.run = True

        self.history = self.history[1:] + [sample]
        self.history_flags = self.history_flags[1:] + [flags]
        self.carry |= flags
        self.samples += 1

        if adjust is None:
            adjust = step * 128
        advanced = min(max(self.acc + adjust, ACC_FLOOR), ACC_LIMIT)
        positions = [advanced - ONE + k * period for k in range(4)]
        due = sum(1 for k in range(3) if positions[k] < 0)
        self.acc = positions[due]

        queue = []
        lost = 0
        if self.backlog is not None:
            queue.append((PREVIOUS, self.backlog))
        for q in positions[:due]:
            kind = classify(q)
            if kind == LOST:
                lost += 1
            else:
                queue.append((kind, (q & FRAC_MASK) >> MU_SHIFT))
        out = queue[0] if queue else None
        self.backlog = None
        dropped = lost
        for kind, mu in queue[1:]:
            if kind == CURRENT and self.backlog is None:
                self.backlog = mu
            else:
                dropped += 1
        slip = dropped > 0 or loop_slip
        if slip:
            self.carry |= FLAG_SLIP
        if out is None:
            return None, slip
        kind, mu = out
        lo = 0 if kind == PREVIOUS else 1
        # strobe time in units of 2^-12 samples from the run's sample 0
        self.strobe = (self.samples - CURRENT_LAG - 2 + lo) * 4096 + mu
        taps = self.history[lo:lo + TAPS]
        word_flags = self.carry
        for tap_flags in self.history_flags[lo:lo + TAPS]:
            word_flags |= tap_flags
        self.carry = 0
        return (farrow(taps, mu), word_flags), slip

    def disable(self):
        self.__init__()


def _per_frame(setting, frame, current):
    if isinstance(setting, dict):
        return setting.get(frame, current)
    if isinstance(setting, (list, tuple)):
        return setting[frame]
    return setting


def itr_track(x, flags, bit_period, start_phase, steps=None, loads=()):
    """Run the frame algorithm on one run of one track.

    x and flags hold one entry per frame, with None in x for an invalid
    word. bit_period and start_phase are register values, each a constant,
    a per-frame list, or a dict {frame: value} of changes. steps maps a
    frame to the TRK_PHASE_STEP value taken in that frame (a step of an
    invalid frame stays pending for the next valid one, and a later write
    replaces it). loads lists the frames with a PHASE_LOAD pending. Returns
    (frame, value, flags) for every output word, with the frame in whose
    cycle the word leaves the unit.
    """
    steps = steps or {}
    loads = set(loads)
    state = TrackTiming()
    out = []
    period = _per_frame(bit_period, 0, None)
    start = _per_frame(start_phase, 0, None)
    pending_step = 0
    pending_load = False
    for frame, (sample, word_flags) in enumerate(zip(x, flags)):
        period = _per_frame(bit_period, frame, period)
        start = _per_frame(start_phase, frame, start)
        if frame in steps:
            pending_step = sfield(steps[frame], 0, 16)
        pending_load = pending_load or frame in loads
        if sample is None:
            continue
        result, _ = state.frame(sample, word_flags, period & 0xFFFFFF, start & 0xFFFF,
                                pending_step, pending_load)
        pending_step = 0
        pending_load = False
        if result is not None:
            out.append((frame + LATENCY_FRAMES, result[0], result[1]))
    return out


class TimingRecovery:
    """Cycle model of rft_itr for one lane.

    command_cycles(slot) returns (phase_loads, phase_steps): the cycles of
    the track's PHASE_LOAD pulses and (cycle, value) of its TRK_PHASE_STEP
    pulses as the unit sees them.
    """

    def __init__(self, tracks_per_lane, track_regs, command_cycles):
        self.tracks_per_lane = tracks_per_lane
        self.track_regs = track_regs
        self.command_cycles = command_cycles

    def run(self, agc_words):
        states = {slot: TrackTiming() for slot in range(4)}
        commands = {}
        for slot in range(self.tracks_per_lane):
            loads, step_writes = self.command_cycles(slot)
            commands[slot] = (sorted(loads), sorted(step_writes))
        pending = {slot: [None, False] for slot in range(4)}
        out = []
        slips = []
        for word in agc_words:
            slot = word.slot
            cycle = word.cycle + LATENCY
            if slot >= self.tracks_per_lane:
                out.append(Word(cycle, slot, False))
                continue
            loads, step_writes = commands[slot]
            while loads and loads[0] <= word.cycle:
                loads.pop(0)
                pending[slot][1] = True
            while step_writes and step_writes[0][0] <= word.cycle:
                pending[slot][0] = sfield(step_writes.pop(0)[1], 0, 16)
            regs = self.track_regs(slot)
            ctrl = regs.value(regmap.TRK_CTRL, word.cycle)
            if not (ctrl >> regmap.CTRL_ENABLE) & 1:
                states[slot].disable()
                pending[slot] = [None, False]
                out.append(Word(cycle, slot, False))
                continue
            if not word.valid:
                out.append(Word(cycle, slot, False))
                continue
            period = field(regs.value(regmap.TRK_BIT_PERIOD, word.cycle), 0, 24)
            start = field(regs.value(regmap.TRK_START_PHASE, word.cycle), 0, 16)
            step = pending[slot][0] or 0
            result, slip = states[slot].frame(word.value, word.flags, period, start, step,
                                              pending[slot][1])
            pending[slot] = [None, False]
            if slip:
                slips.append((cycle, slot))
            if result is None:
                out.append(Word(cycle, slot, False))
            else:
                out.append(Word(cycle, slot, True, result[0], result[1]))
        out.sort(key=lambda item: item.cycle)
        self.slips = slips
        return out


# timing loop

PERIOD_MIN = 0x2028F6 << 8
PERIOD_MAX = 0xA00000 << 8
LOOP_EN = 0
KP_ACQ, KI_ACQ, KP_TRK, KI_TRK = 8, 13, 20, 25
GAIN_W = 5
SLIP_WIN_LSB, SLIP_WIN_W = 0, 4
SLIP_BOUND_LSB, SLIP_BOUND_W = 16, 12
HOLD_LIMIT = (1 << 16) - 1
HOLD_SLIP = 1 << 15


def _clamp(value, low, high):
    return max(low, min(high, value))


@dataclass
class LoopState:
    """Per-track state of the timing loop next to the NCO."""

    frequency: int = 0
    window_sum: int = 0
    window_count: int = 0
    hold: int = 0

    def frame(self, loop_cfg, slip_cfg, bit_period, restart, error, hold_adapt):
        """Loop arithmetic of one valid frame.

        error is the pending error taken by the frame, (z, frozen, acq), or
        None. Returns (T_f, p, slip).
        """
        if not loop_cfg >> LOOP_EN & 1 or restart:
            self.frequency = bit_period << 8
            self.window_sum = 0
            self.window_count = 0
            self.hold = 0
            return bit_period, 0, False
        period = self.frequency >> 8
        if error is None or hold_adapt:
            return period, 0, False
        z, frozen, acq = error
        kp = field(loop_cfg, KP_ACQ if acq else KP_TRK, GAIN_W)
        ki = field(loop_cfg, KI_ACQ if acq else KI_TRK, GAIN_W)
        window = field(slip_cfg, SLIP_WIN_LSB, SLIP_WIN_W)
        bound = field(slip_cfg, SLIP_BOUND_LSB, SLIP_BOUND_W)
        hold_slip = False
        window_slip = False
        p = 0
        if frozen:
            self.hold = min(self.hold + bound, HOLD_LIMIT)
            hold_slip = self.hold >= HOLD_SLIP
            if hold_slip:
                self.hold = 0
        else:
            self.hold = 0
            p = _clamp((z << 16) >> kp, -(1 << 20), (1 << 20) - 1)
            self.frequency = _clamp(self.frequency + ((z << 16) >> ki), PERIOD_MIN, PERIOD_MAX)
        if window:
            self.window_sum = _clamp(self.window_sum + p, -(1 << 23), (1 << 23) - 1)
            self.window_count += 1
            window_slip = self.window_sum >= (period >> 1) or self.window_sum <= -(period >> 1)
            if window_slip or self.window_count == 1 << window:
                self.window_sum = 0
                self.window_count = 0
        return period, p, hold_slip or window_slip
