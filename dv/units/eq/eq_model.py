"""Cycle model of the equalizer with its LMS update, written from the equalizer chapter."""

SLOTS = 4
X_W = 10
Y_W = 8
COEF_W = 10
FRAC_W = 10
ACC_W = COEF_W + FRAC_W
ERR_MAX = 31
TDET_DELAY = 8
LATENCY = 4
SETTLE_STEPS = 4

FLAG_ERASE = 1
FLAG_FREEZE = 2
FLAG_SLIP = 4
FLAG_PRE = 8

CTRL_ENABLE = 1 << 0
CTRL_ADAPT_HOLD = 1 << 2
EQ_LMS_EN = 1 << 0
EQ_STEP_LSB = 4

COEF_BASE = 0x100
WINDOW_MASK = 0xFC0


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def rounded_shift(value, shift):
    """value / 2^shift rounded to nearest, halves upward."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def in_range(acc):
    return -(1 << (ACC_W - 1)) <= acc < (1 << (ACC_W - 1))


class Track:
    """One track: its history of valid interpolants and its accumulators."""

    def __init__(self, taps):
        self.taps = taps
        self.main = taps // 2
        self.history = []
        self.by_step = {}
        self.first_step = 0
        self.acc = [0] * taps
        self.acc[self.main] = 0x100 << FRAC_W

    def coef(self, index):
        return self.acc[index] >> FRAC_W

    def coefs(self):
        return [self.coef(i) for i in range(self.taps)]

    def entry(self, back):
        """(z, flags) of the word `back` valid words before the newest one."""
        if back < len(self.history):
            return self.history[-1 - back]
        return (0, 0)

    def clear(self, next_step):
        self.history = []
        self.first_step = next_step

    def at_step(self, step):
        """(z, flags) of the track's valid word number `step`."""
        if step < self.first_step:
            return (0, 0)
        return self.by_step[step]

    def push(self, step, sample, flags):
        self.by_step[step] = (sample, flags)
        self.by_step.pop(step - 64, None)
        self.history.append((sample, flags))
        # keep what the filter and the LMS can reach
        limit = self.taps + TDET_DELAY + 4
        if len(self.history) > 4 * limit:
            self.history = self.history[-limit:]

    def filter(self):
        acc = sum(self.coef(i) * self.entry(i)[0] for i in range(self.taps))
        y = max(-128, min(127, (acc + (1 << 8)) >> 9))
        flags = self.entry(self.main)[1] & (FLAG_ERASE | FLAG_SLIP | FLAG_PRE)
        if any(self.entry(i)[1] & FLAG_FREEZE for i in range(self.taps)):
            flags |= FLAG_FREEZE
        return y, flags

    def write(self, index, value):
        value = signed(value, COEF_W)
        low, high = self.main - 1, self.main + 1
        self.acc[index] = value << FRAC_W
        if index in (low, high):
            # the pair keeps one fraction
            other = high if index == low else low
            self.acc[other] = (self.acc[other] >> FRAC_W) << FRAC_W

    def update(self, error, regressor, step):
        low, high = self.main - 1, self.main + 1
        prod = [error * regressor[i] for i in range(self.taps)]
        new = list(self.acc)
        for i in range(self.taps):
            if i in (self.main, low, high):
                continue
            value = self.acc[i] + rounded_shift(prod[i], step)
            if in_range(value):
                new[i] = value
        pair = rounded_shift(prod[low] + prod[high], step + 1)
        if in_range(self.acc[low] + pair) and in_range(self.acc[high] + pair):
            new[low] = self.acc[low] + pair
            new[high] = self.acc[high] + pair
        self.acc = new


class Equalizer:
    """The unit, stepped one cycle at a time.

    step() takes the inputs of one cycle and returns the outputs seen in
    that cycle. Error words are produced by the caller, which reads the
    model's own output stream through y_of().
    """

    def __init__(self, taps, tracks_per_lane=SLOTS):
        self.taps = taps
        self.tracks_per_lane = tracks_per_lane
        self.updates = 0
        self.skipped = 0
        self.reset()

    def reset(self):
        self.tracks = [Track(self.taps) for _ in range(SLOTS)]
        self.out = [(0, 0, 0, 0)] * LATENCY
        self.ack = (0, 0)
        self.pending = None
        self.slot_before = 0
        self.slot_steps = 0
        self.input_step = [[None] * 2 for _ in range(SLOTS)]
        self.steps = [0] * SLOTS
        self.outputs = [dict() for _ in range(SLOTS)]

    def y_of(self, slot, step):
        return self.outputs[slot].get(step)

    def step_due(self, slot):
        """Step of the input word two frames back, or None."""
        return self.input_step[slot][0]

    def cycle(self, slot, itr, tdet, ctrl, eq_cfg, ureg, in_reset=False):
        """One clock cycle. itr = (valid, sample, flags); tdet = (valid,
        track, y, s, flags); ureg = (req, write, track, addr, wdata).
        Returns (valid, track, y, flags, ack, rdata) seen during the cycle."""
        valid_out, track_out, y_out, flags_out = self.out[0]
        ack, rdata = self.ack
        seen = (valid_out, track_out, y_out, flags_out, ack, rdata)
        if in_reset:
            self.reset()
            return (0, 0, 0, 0, 0, 0)

        settled = self.slot_steps == SETTLE_STEPS
        track = self.tracks[slot]
        ctrl_word = ctrl[slot] if slot < self.tracks_per_lane else 0
        cfg_word = eq_cfg[slot] if slot < self.tracks_per_lane else 0

        # register access in the track's slot
        self.ack = (0, 0)
        stored = False
        if self.pending is not None and settled and self.pending[1] == slot:
            write, _, index, wdata = self.pending
            data = 0
            stored = bool(write)
            if index < self.taps:
                if write:
                    track.write(index, wdata & ((1 << COEF_W) - 1))
                else:
                    data = track.coef(index) & ((1 << COEF_W) - 1)
            self.ack = (1, data)
            self.pending = None

        # LMS step, on the line before this cycle's word
        tdet_valid, tdet_track, tdet_y, tdet_s, tdet_flags = tdet
        go = False
        regressor = None
        error = 0
        if tdet_valid and tdet_track == slot and settled:
            newest = self.step_due(slot)
            if newest is None:
                raise ValueError("error word without a valid input word two frames before")
            j = newest - TDET_DELAY
            span = [track.at_step(j - i) for i in range(self.taps)]
            regressor = [entry[0] for entry in span]
            frozen = bool(tdet_flags & FLAG_FREEZE) or any(e[1] & FLAG_FREEZE for e in span)
            error = max(-ERR_MAX, min(ERR_MAX, signed(tdet_s, 10) - signed(tdet_y, Y_W)))
            go = (cfg_word & EQ_LMS_EN and not ctrl_word & CTRL_ADAPT_HOLD and not frozen
                  and not stored)
            if not go:
                self.skipped += 1

        # the word of this cycle
        valid, sample, flags = itr
        if valid:
            track.push(self.steps[slot], signed(sample, X_W), flags)
            y, out_flags = track.filter()
            self.outputs[slot][self.steps[slot]] = y
            self.input_step[slot].append(self.steps[slot])
            self.steps[slot] += 1
            word = (1, slot, y & 0xFF, out_flags)
        else:
            if not ctrl_word & CTRL_ENABLE:
                track.clear(self.steps[slot])
            self.input_step[slot].append(None)
            word = (0, slot, 0, 0)
        self.input_step[slot].pop(0)

        if go:
            step = (cfg_word >> EQ_STEP_LSB) & 7
            track.update(error, regressor, step)
            self.updates += 1

        self.out = self.out[1:] + [word]

        # new request, taken at the clock edge
        req, write, req_track, addr, wdata = ureg
        if req and (addr & WINDOW_MASK) == COEF_BASE:
            self.pending = (write, req_track, (addr >> 2) & 0xF, wdata)

        # slot settling
        if slot != (self.slot_before + 1) % SLOTS:
            self.slot_steps = 0
        elif self.slot_steps != SETTLE_STEPS:
            self.slot_steps += 1
        self.slot_before = slot
        return seen
