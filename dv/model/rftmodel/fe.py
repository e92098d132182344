"""Front end of one lane, bit-exact and cycle-exact per the front end chapter."""

from dataclasses import dataclass, field as dataclass_field

from . import regmap
from .fixed import field, sat, sfield

FLAG_ERASE = 1
FLAG_FREEZE = 2
FLAG_SLIP = 4

EVT_SAT = 0
EVT_TA = 1
EVT_DROPOUT = 2
EVT_FRAME_ERR = 3

STAGES = 4
E_W = 24
XQ_W = 10


@dataclass
class TrackState:
    estimate: int = 0
    code: int = 0
    baseline: int = 0
    envelope: int = 0
    weak: int = 0
    ta: bool = False
    dropout: bool = False


@dataclass
class Word:
    """One output word of a slot-locked unit."""

    cycle: int
    slot: int
    valid: bool
    value: int = 0
    flags: int = 0
    ofs_code: int = 0
    events: list = dataclass_field(default_factory=list)
    dropout: bool = False


def offset_code(estimate):
    return estimate >> 16


def offset_band(code, estimate, hyst):
    """c' of the band test: c while c*2^16 - H <= E' < (c+1)*2^16 + H, else E' >> 16."""
    band = hyst << 12
    if (code << 16) - band <= estimate < ((code + 1) << 16) + band:
        return code
    return offset_code(estimate)


def initial_state(ofs_init):
    return TrackState(estimate=ofs_init << 16, code=ofs_init)


def condition(state, x, regs, window):
    """One valid word of a track: returns (xq, flags, events, new state).

    regs maps a stage number to a function offset -> register value as seen
    in that stage.
    """
    ta_reg = regs[3](regmap.FE_TA)
    dropout_reg = regs[3](regmap.FE_DROPOUT)

    # stage 1
    rounding = (2 * (state.estimate - (state.code << 16)) + (1 << 15)) >> 16
    xd = 2 * x - rounding
    saturated = x in (-128, 127)

    # stage 2
    ta_shift = field(regs[2](regmap.FE_TA), 16, 4)
    env_shift = field(regs[2](regmap.FE_DROPOUT), 16, 4)
    baseline = state.baseline + ((xd * 256 - state.baseline) >> ta_shift)
    envelope = state.envelope + ((abs(xd) * 256 - state.envelope) >> env_shift)
    square = xd * xd

    # stage 3
    threshold = field(ta_reg, 8, 8) if state.ta else field(ta_reg, 0, 8)
    ta = abs(baseline) >= threshold * 512
    low = envelope < field(dropout_reg, 0, 8) * 512
    weak = min(state.weak + 1, 255) if low else 0
    dropout = low and (state.dropout or weak >= field(dropout_reg, 8, 8))
    alpha = sfield(regs[3](regmap.FE_ASYM), 0, 10)
    asym = (alpha * square + (1 << 15)) >> 16

    # stage 4
    xq = sat(xd - asym, XQ_W)
    dc = regs[4](regmap.FE_DC)
    ctrl = regs[4](regmap.TRK_CTRL)
    ofs_init = sfield(dc, 0, 8)
    hyst = field(regs[4](regmap.AGC_LOOP), 4, 2)
    if not (ctrl >> regmap.CTRL_DC_LOOP_EN) & 1:
        estimate = ofs_init << 16
        code = ofs_init
    else:
        if (ctrl >> regmap.CTRL_ADAPT_HOLD) & 1 or saturated or dropout or window:
            estimate = state.estimate
        else:
            shift = field(dc, 12, 4) if ta else field(dc, 8, 4)
            estimate = sat(state.estimate + xq * (1 << (15 - shift)), E_W)
        code = offset_band(state.code, estimate, hyst)

    flags = FLAG_ERASE | FLAG_FREEZE if (saturated or ta or dropout or window) else 0
    events = []
    if saturated:
        events.append(EVT_SAT)
    if ta and not state.ta:
        events.append(EVT_TA)
    if dropout and not state.dropout:
        events.append(EVT_DROPOUT)
    if window:
        events.append(EVT_FRAME_ERR)
    new_state = TrackState(estimate, code, baseline, envelope, weak, ta, dropout)
    return xq, flags, events, new_state


class FrontEnd:
    """Cycle model of rft_fe for one lane.

    track_regs(slot) gives the TrackRegisters of a slot. Cycles are those of
    the ADC dump, and slot_phase is u - cycle mod 4 for the chapter's cycle
    numbering u (output word of cycle u has slot u mod 4).
    """

    def __init__(self, tracks_per_lane, track_regs, slot_phase=0):
        self.tracks_per_lane = tracks_per_lane
        self.track_regs = track_regs
        self.slot_phase = slot_phase

    def run(self, adc):
        """adc: list of (cycle, sample, frame) with consecutive cycles.

        Returns every output word, one per cycle, in cycle order.
        """
        if not adc:
            return []
        first = adc[0][0]
        samples = [row[1] for row in adc]
        frames = [row[2] for row in adc]
        count = len(adc)
        states = [TrackState() for _ in range(4)]
        delay = 0
        locked_from = None
        window_until = -1
        words = []
        for index in range(count + 1 + 3):
            cycle = first + index
            marker = index - 1
            if 0 <= marker < count and frames[marker]:
                wanted = (3 - (first + marker + self.slot_phase)) % 4
                if locked_from is None:
                    locked_from = marker
                elif wanted != delay:
                    window_until = index + 3
                delay = wanted
            slot = (cycle + self.slot_phase) % 4
            port = index - 1 - delay
            words.append(self._stage_one(cycle, slot, port, count, samples, states,
                                         locked_from, index <= window_until))
        return [word for word in words if word is not None]

    def _stage_one(self, cycle, slot, port, count, samples, states, locked_from, window):
        out_cycle = cycle + STAGES
        if slot >= self.tracks_per_lane:
            states[slot] = TrackState()
            return Word(out_cycle, slot, False)
        regs = self.track_regs(slot)
        views = {stage: (lambda offset, at=cycle + stage - 1: regs.value(offset, at))
                 for stage in range(1, 5)}
        state = states[slot]
        enabled = (views[1](regmap.TRK_CTRL) >> regmap.CTRL_ENABLE) & 1
        ofs_init = sfield(views[4](regmap.FE_DC), 0, 8)
        if not enabled:
            states[slot] = initial_state(ofs_init)
            return Word(out_cycle, slot, False, ofs_code=ofs_init)
        valid = locked_from is not None and locked_from <= port < count
        if not valid:
            dc_loop = (views[4](regmap.TRK_CTRL) >> regmap.CTRL_DC_LOOP_EN) & 1
            if dc_loop:
                hyst = field(views[4](regmap.AGC_LOOP), 4, 2)
                state.code = offset_band(state.code, state.estimate, hyst)
            else:
                state.estimate = ofs_init << 16
                state.code = ofs_init
            return Word(out_cycle, slot, False, ofs_code=state.code, dropout=state.dropout)
        xq, flags, events, states[slot] = condition(state, samples[port], views, window)
        return Word(out_cycle, slot, True, xq, flags, states[slot].code, events,
                    states[slot].dropout)


def fe_track(samples, registers, window=()):
    """Front end of one enabled, locked track with fixed registers.

    samples are the track's ADC codes, one per frame, registers a dict
    {offset: value} (missing ones take their reset values) and window the
    indices of samples that lie in a realignment window. Returns
    (xq, flags, events, offset code) per sample.
    """
    values = dict(regmap.TRACK_RESET)
    values.update(registers)
    views = {stage: values.__getitem__ for stage in range(1, 5)}
    window = set(window)
    state = initial_state(sfield(values[regmap.FE_DC], 0, 8))
    out = []
    for index, x in enumerate(samples):
        xq, flags, events, state = condition(state, x, views, index in window)
        out.append((xq, flags, events, state.code))
    return out
