"""Equalizer FIR per the equalizer chapter."""

from . import regmap
from .fe import FLAG_ERASE, FLAG_FREEZE, FLAG_SLIP, Word

FLAG_PRE = 8
from .fixed import field, sat, sfield
from .tdet import DELAY as TDET_DELAY

LATENCY = 4
Y_W = 8
COEF_W = 10
FRACTION_W = 10
ACC_LOW = -(1 << 19)
ACC_HIGH = (1 << 19) - 1
ERROR_LIMIT = 31
LMS_EN = 1
STEP_LSB = 4
STEP_W = 3


def main_tap(taps):
    return taps // 2


def filter_output(line, coefs):
    """line[i] is z_(k-i) as (sample, flags). Returns (y, flags)."""
    taps = len(coefs)
    acc = sum(coefs[index] * line[index][0] for index in range(taps))
    y = sat((acc + (1 << 8)) >> 9, Y_W)
    main = line[main_tap(taps)][1]
    flags = main & (FLAG_ERASE | FLAG_SLIP | FLAG_PRE)
    if any(entry[1] & FLAG_FREEZE for entry in line[:taps]):
        flags |= FLAG_FREEZE
    return y, flags


def fir_track(z, flags, coefs, eq_cfg=0):
    """Equalize one track's interpolants.

    z and flags hold the track's input words in order, with None in z for an
    invalid word. coefs is a list of FIR_TAPS coefficients, or a dict
    {input index: list} of sets that apply from that input word on (index 0
    must be present). eq_cfg is not read here, lms_track runs the LMS.
    Returns (y, flags) for every valid input word.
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
    the track at the input after that cycle. With a tentative detector
    (tdet.TentativeDetector) the LMS update runs as EQ_CFG asks, and
    tentative holds the detector's words in the order they leave it.
    """

    def __init__(self, tracks_per_lane, fir_taps, track_regs, coef_writes, tentative=None):
        self.tracks_per_lane = tracks_per_lane
        self.fir_taps = fir_taps
        self.track_regs = track_regs
        self.coef_writes = coef_writes
        self.tentative = tentative
        self.tentative_words = []
        self.updates = []
        self.coefficients = {}
        self.trace = {}
        self.slot_residue = {}

    def start(self):
        taps = self.fir_taps
        reset = [0] * taps
        reset[main_tap(taps)] = regmap.MAIN_TAP_RESET << FRACTION_W
        self.accumulators = {slot: list(reset) for slot in range(4)}
        self.lines = {slot: [(0, 0)] * taps for slot in range(4)}
        self.regressors = {slot: [] for slot in range(4)}
        self.arriving = {}
        self.pending = {slot: sorted(self.coef_writes(slot)) if slot < self.tracks_per_lane
                        else [] for slot in range(4)}

    def step(self, word):
        """The equalizer word of one input word, and the LMS step of the error
        word that arrives in the same cycle. With a tentative detector, the
        tentative word of the output is appended to tentative_words."""
        taps = self.fir_taps
        slot = word.slot
        accumulators = self.accumulators[slot]
        served = False
        pending = self.pending[slot]
        while pending and pending[0][0] < word.cycle:
            _, index, value = pending.pop(0)
            if index < taps:
                write_coefficient(accumulators, index, sfield(value, 0, COEF_W))
                served = True
        coefs = [value >> FRACTION_W for value in accumulators]
        cycle = word.cycle + LATENCY
        if slot >= self.tracks_per_lane:
            return Word(cycle, slot, False)
        trace = self.trace.setdefault(slot, [])
        if not trace or trace[-1][1] != coefs:
            trace.append((word.cycle, coefs))
        self.slot_residue[slot] = word.cycle % 4
        regs = self.track_regs(slot)
        ctrl = regs.value(regmap.TRK_CTRL, word.cycle)
        if not word.valid:
            # A disabled track's line is cleared by its invalid words only,
            # so interpolants already in flight keep their outputs.
            if not (ctrl >> regmap.CTRL_ENABLE) & 1:
                self.lines[slot] = [(0, 0)] * taps
            out = Word(cycle, slot, False)
        else:
            self.lines[slot] = [(word.value, word.flags)] + self.lines[slot][:taps - 1]
            y, flags = filter_output(self.lines[slot], coefs)
            out = Word(cycle, slot, True, y, flags)
            self.regressors[slot] = (self.regressors[slot]
                                     + [list(self.lines[slot])])[-(TDET_DELAY + 1):]

        if self.tentative is not None:
            regressors = self.regressors[slot]
            tentative = self.tentative.word(out)
            self.tentative_words.append(tentative)
            self.arriving[tentative.cycle] = (
                tentative, regressors[0] if len(regressors) == TDET_DELAY + 1 else None)
            error, regressor = self.arriving.pop(word.cycle, (None, None))
            if error is not None and error.valid and regressor is not None:
                cfg = regs.value(regmap.EQ_CFG, word.cycle)
                hold = (ctrl >> regmap.CTRL_ADAPT_HOLD) & 1
                frozen = (error.flags & FLAG_FREEZE
                          or any(entry[1] & FLAG_FREEZE for entry in regressor))
                if cfg & LMS_EN and not hold and not frozen and not served:
                    lms_update(accumulators, regressor, error.s - error.y,
                               field(cfg, STEP_LSB, STEP_W))
                    self.updates.append((word.cycle, slot))
        self.coefficients[slot] = [value >> FRACTION_W for value in accumulators]
        return out

    def run(self, itr_words):
        self.start()
        return [self.step(word) for word in itr_words]


def write_coefficient(accumulators, index, value):
    """FIR_COEF write: c set, fraction of the tap (and of its pair) cleared."""
    taps = len(accumulators)
    main = main_tap(taps)
    accumulators[index] = value << FRACTION_W
    if index in (main - 1, main + 1):
        other = 2 * main - index
        accumulators[other] = (accumulators[other] >> FRACTION_W) << FRACTION_W


def _round_shift(value, shift):
    return (value + ((1 << (shift - 1)) if shift else 0)) >> shift


def lms_update(accumulators, regressor, negative_error, step):
    """One LMS step on the accumulators of one track, in place.

    regressor[i] is (z_(j-i), flags), negative_error is s - y.
    """
    taps = len(accumulators)
    main = main_tap(taps)
    q = max(-ERROR_LIMIT, min(ERROR_LIMIT, negative_error))
    products = [q * regressor[index][0] for index in range(taps)]
    for index in range(taps):
        if index in (main - 1, main, main + 1):
            continue
        new = accumulators[index] + _round_shift(products[index], step)
        if ACC_LOW <= new <= ACC_HIGH:
            accumulators[index] = new
    pair = _round_shift(products[main - 1] + products[main + 1], step + 1)
    low, high = accumulators[main - 1] + pair, accumulators[main + 1] + pair
    if ACC_LOW <= low <= ACC_HIGH and ACC_LOW <= high <= ACC_HIGH:
        accumulators[main - 1] = low
        accumulators[main + 1] = high


def lms_track(z, flags, coefs, errors, step):
    """LMS of one track whose every frame carries a valid interpolant.

    z and flags are the interpolants, coefs the starting coefficients, and
    errors(j, y) gives (s, freeze) of the tentative word of step j, or None
    for no word. The word of step j reaches the equalizer with interpolant
    j + D + 2 and its update applies from the interpolant after that one.
    Returns the y of every word and the coefficients that each word used.
    """
    taps = len(coefs)
    accumulators = [value << FRACTION_W for value in coefs]
    line = [(0, 0)] * taps
    lines = []
    ys = []
    trace = []
    for index, (sample, word_flags) in enumerate(zip(z, flags)):
        coefficients = [value >> FRACTION_W for value in accumulators]
        line = [(sample, word_flags)] + line[:taps - 1]
        lines.append(list(line))
        y, _ = filter_output(line, coefficients)
        ys.append(y)
        trace.append(coefficients)
        j = index - TDET_DELAY - 2
        if j < 0:
            continue
        result = errors(j, ys[j])
        if result is None:
            continue
        s, freeze = result
        if not freeze and not any(entry[1] & FLAG_FREEZE for entry in lines[j]):
            lms_update(accumulators, lines[j], s - ys[j], step)
    return ys, trace
