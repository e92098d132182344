"""Servo demodulator: bit-exact model of every head, and a floating-point
demodulator with the same pulse, stripe and frame structure for accuracy."""

import math
import os
import re
from bisect import bisect_right
from collections import namedtuple

import numpy as np

HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "rtl",
                      "include", "rft_servo.vh")


def header_constants(path=HEADER):
    """Integer localparams of the servo include file, by name."""
    values = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            match = re.match(r"\s*localparam\s+(?:\[[^\]]*\]\s*|integer\s+)?(\w+)\s*=\s*([^;]+);",
                             line)
            if not match:
                continue
            expression = re.sub(r"\d+'([dhb])([0-9A-Fa-f_]+)",
                                lambda m: str(int(m.group(2).replace("_", ""),
                                                  {"d": 10, "h": 16, "b": 2}[m.group(1)])),
                                match.group(2))
            expression = re.sub(r"[A-Za-z_]\w*", lambda m: str(values[m.group(0)]), expression)
            values[match.group(1)] = int(eval(expression, {"__builtins__": {}}))  # noqa: S307
    return values


C = header_constants()

HEADS = C["SRV_HEADS"]
SRV_FIFO_PER_HEAD = C["SRV_FIFO_PER_HEAD"]
BLOCK = C["BLOCK_SERVO"]
COUNT_W = C["SRV_COUNT_W"]
PULSE_W = C["SRV_PULSE_W"]
STRIPE_W = C["SRV_STRIPE_W"]
ACC_W = C["SRV_ACC_W"]
PITCH_W = C["SRV_PITCH_W"]
HIST_W = C["SRV_HIST_W"]
HIST_LEN = C["SRV_HIST_LEN"]
RATIO_W = C["SRV_RATIO_W"]
PES_W = C["SRV_PES_W"]
SPEED_W = C["SRV_SPEED_W"]
FCOUNT_W = C["SRV_FCOUNT_W"]
SYNC_W = C["SRV_SYNC_W"]
WORD_W = C["SRV_WORD_W"]
LPOS_BITS = C["SRV_LPOS_BITS"]
D_MAX = C["SRV_D_MAX"]
AMP_FRAC = C["SRV_AMP_FRAC"]
CNT_MAX = (1 << C["SRV_CNT_W"]) - 1

MASK22 = (1 << PULSE_W) - 1
MASK23 = (1 << STRIPE_W) - 1
MASK_ACC = (1 << ACC_W) - 1
MASK_PITCH = (1 << PITCH_W) - 1

# registers
CTRL = C["R_SRV_CTRL"]
PITCH_INIT = C["R_SRV_PITCH_INIT"]
DETECT = C["R_SRV_DETECT"]
AMP_INIT = C["R_SRV_AMP_INIT"]
FRAME_CFG = C["R_SRV_FRAME_CFG"]
PES_K = C["R_SRV_PES_K"]
PES_R0 = C["R_SRV_PES_R0"]
SYNC = C["R_SRV_SYNC"]
STATUS = C["R_SRV_STATUS"]
PITCH = C["R_SRV_PITCH"]
LAST_LO = C["R_SRV_LAST_LO"]
LAST_HI = C["R_SRV_LAST_HI"]
LPOS_WORD = C["R_SRV_LPOS_WORD"]
IRQ_STATUS = C["R_SRV_IRQ_STATUS"]
IRQ_ENABLE = C["R_SRV_IRQ_ENABLE"]
COUNT_BASE = C["R_SRV_COUNT_BASE"]
NUM_COUNTS = C["SRV_NUM_COUNTS"]

WRITABLE = {
    CTRL: 0x3,
    PITCH_INIT: (1 << C["SRV_PITCH_INIT_W"]) - 1,
    DETECT: (1 << 24) - 1,
    AMP_INIT: (1 << 12) - 1,
    FRAME_CFG: 0xF | (((1 << C["SRV_LPOS_THR_W"]) - 1) << C["F_SRV_LPOS_THR_LSB"]),
    PES_K: 0xFFFF,
    PES_R0: 0xFFFF,
    SYNC: 0xFF,
    IRQ_ENABLE: (1 << C["SRV_IRQ_W"]) - 1,
}

# Registers of scope Block: one for the block, reached through every head's
# address. The others are held per head.
BLOCK_SCOPE = frozenset([PITCH_INIT, DETECT, AMP_INIT, FRAME_CFG, SYNC, LAST_LO, LAST_HI]
                        + [COUNT_BASE + 4 * index for index in range(NUM_COUNTS)])

RESET = {
    CTRL: 0,
    PITCH_INIT: C["SRV_PITCH_INIT_RESET"],
    DETECT: (C["SRV_THR_FRAC_RESET"] << C["F_SRV_THR_FRAC_LSB"])
    | (C["SRV_AMP_DECAY_RESET"] << C["F_SRV_AMP_DECAY_LSB"])
    | (C["SRV_DC_SHIFT_RESET"] << C["F_SRV_DC_SHIFT_LSB"])
    | (C["SRV_THR_MIN_RESET"] << C["F_SRV_THR_MIN_LSB"]),
    AMP_INIT: C["SRV_AMP_INIT_RESET"],
    FRAME_CFG: C["SRV_LOSS_COUNT_RESET"] | (C["SRV_LPOS_THR_RESET"] << C["F_SRV_LPOS_THR_LSB"]),
    PES_K: C["SRV_PES_K_RESET"],
    PES_R0: C["SRV_PES_R0_RESET"],
    SYNC: C["SRV_SYNC_RESET"],
    IRQ_ENABLE: 0,
}

# events: counter index and status bit
EVT_FRAME = C["SRV_EVT_FRAME"]
EVT_BAD = C["SRV_EVT_BAD"]
EVT_LOSS = C["SRV_EVT_LOSS"]
EVT_WORD = C["SRV_EVT_WORD"]
EVT_ERASED = C["SRV_EVT_ERASED"]
EVT_OVERFLOW = C["SRV_EVT_OVERFLOW"]
EVENT_NAMES = {EVT_FRAME: "FRAME", EVT_BAD: "BAD_FRAME", EVT_LOSS: "LOSS", EVT_WORD: "WORD",
               EVT_ERASED: "ERASED_WORD", EVT_OVERFLOW: "OVERFLOW"}
IRQ_BIT = {EVT_LOSS: C["SRV_IRQ_LOSS"], EVT_WORD: C["SRV_IRQ_WORD"],
           EVT_OVERFLOW: C["SRV_IRQ_OVERFLOW"], EVT_BAD: C["SRV_IRQ_BAD"]}

ST_OFF = C["SRV_ST_OFF"]
ST_SEARCH = C["SRV_ST_SEARCH"]
ST_LOCK = C["SRV_ST_LOCK"]

# servo format
THETA_DEG = 6.0
FRAME_UM = 200.0
AC_UM = 100.0
UM_PER_RATIO = AC_UM / (2.0 * math.tan(math.radians(THETA_DEG)))
HEAD_RATE = 1e9 / 3.0 / HEADS  # samples per second of one head

# samples from the frame logic's visit that changes D to the first sample
# whose window may use it
D_LATENCY = 4

# pulse pairing limit in SEARCH, in samples
SEARCH_PAIRING = 256

# bursts by frame position, forward and reverse, with their sizes
BURST_SIZE = {"A": 5, "B": 5, "C": 4, "D": 4}
POSITION_NAMES = (("A", "B", "C", "D"), ("D", "C", "B", "A"))

# accumulator weights of each numbered stripe: N1, D1, N2, D2, L, S8
_ACCUMULATORS = ("N1", "D1", "N2", "D2", "L", "S8")


def _weights():
    table = {}

    def add(name, number, accumulator, weight):
        key = (name, number)
        row = table.setdefault(key, [0] * len(_ACCUMULATORS))
        row[_ACCUMULATORS.index(accumulator)] += weight

    for i in range(1, 5):
        add("B", i, "N1", 1)
        add("A", i, "N1", -1)
        add("D", i, "N2", 1)
        add("C", i, "N2", -1)
    for i in (1, 3):
        add("C", i, "D1", 2)
        add("A", i, "D1", -2)
        add("D", i, "D2", 2)
        add("B", i, "D2", -2)
    for name in ("A", "B"):
        add(name, 4, "L", 2)
        add(name, 2, "L", -2)
        add(name, 5, "L", -1)
        add(name, 1, "L", 1)
        add(name, 5, "S8", 1)
        add(name, 1, "S8", -1)
    for name in BURST_SIZE:
        for number in range(1, BURST_SIZE[name] + 1):
            table.setdefault((name, number), [0] * len(_ACCUMULATORS))
    return {key: tuple(value) for key, value in table.items()}


WEIGHTS = _weights()


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def initial_d(pitch_init):
    for d, limit in enumerate((80, 160, 320)):
        if pitch_init < limit:
            return d
    return D_MAX


def d_rule(d, pitch):
    """One step of the smoothing-length rule from the integer part of P."""
    whole = int(pitch // 128)
    if d < D_MAX and (whole >> d) >= 80:
        return d + 1
    if d > 0 and (whole >> d) < 32:
        return d - 1
    return d


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


Detect = namedtuple("Detect", "thr_frac amp_decay dc_shift thr_min")


def detect_fields(value):
    return Detect(field(value, C["F_SRV_THR_FRAC_LSB"], 4),
                  field(value, C["F_SRV_AMP_DECAY_LSB"], 4),
                  field(value, C["F_SRV_DC_SHIFT_LSB"], 4),
                  field(value, C["F_SRV_THR_MIN_LSB"], 12))


Record = namedtuple("Record", "cycle value frame pes1 pes2 pes1_valid pes2_valid speed lpos_bit "
                              "lpos_erased bad lock a1_cycle pos1_um pos2_um sums")


Word = namedtuple("Word", "cycle data erased erased_bits")


def record_word(head, frame, pes1, pes2, speed, valid1, valid2, bit, erased, bad, lock):
    return (head | ((frame & 0xFF) << C["SRV_REC_FRAME_LSB"])
            | ((pes1 & 0xFFFF) << C["SRV_REC_PES1_LSB"])
            | ((pes2 & 0xFFFF) << C["SRV_REC_PES2_LSB"])
            | ((speed & 0xFFFF) << C["SRV_REC_SPEED_LSB"])
            | (int(valid1) << C["SRV_REC_PES1_VALID"])
            | (int(valid2) << C["SRV_REC_PES2_VALID"]) | (int(bit) << C["SRV_REC_LPOS_BIT"])
            | (int(erased) << C["SRV_REC_LPOS_ERASED"]) | (int(bad) << C["SRV_REC_BAD"])
            | (int(lock) << C["SRV_REC_LOCK"]))


def decode_record(value):
    """Fields of a 64-bit record as a dict."""
    return {
        "head": value & 3,
        "frame": field(value, C["SRV_REC_FRAME_LSB"], FCOUNT_W),
        "pes1": signed(field(value, C["SRV_REC_PES1_LSB"], PES_W), PES_W),
        "pes2": signed(field(value, C["SRV_REC_PES2_LSB"], PES_W), PES_W),
        "speed": field(value, C["SRV_REC_SPEED_LSB"], SPEED_W),
        "pes1_valid": field(value, C["SRV_REC_PES1_VALID"], 1),
        "pes2_valid": field(value, C["SRV_REC_PES2_VALID"], 1),
        "lpos_bit": field(value, C["SRV_REC_LPOS_BIT"], 1),
        "lpos_erased": field(value, C["SRV_REC_LPOS_ERASED"], 1),
        "bad": field(value, C["SRV_REC_BAD"], 1),
        "lock": field(value, C["SRV_REC_LOCK"], 1),
    }


def pes_um(pes):
    """PES in um (units of 1/256 um)."""
    return pes / 256.0


# --------------------------------------------------------------- registers

class Registers:
    """Timed image of the writable registers as every head sees them. A
    write logged in cycle c is seen by a sample of cycle c or later, and a
    write to a Block register through any head is seen by all four."""

    def __init__(self, writes, resets=()):
        self.changes = {(head, offset): [(-1 << 60, value)] for head in range(HEADS)
                        for offset, value in RESET.items()}
        self.writes = []
        self.releases = sorted(release for _, release in resets)
        events = [(cycle, 0, head, offset, value) for cycle, head, offset, value in writes]
        events += [(release, -1, None, None, None) for _, release in resets]
        for cycle, kind, head, offset, value in sorted(events, key=lambda item: (item[0], item[1])):
            if kind < 0:
                for key in self.changes:
                    self.changes[key].append((cycle, RESET[key[1]]))
                continue
            self.writes.append((cycle, head, offset, value))
            if offset in WRITABLE:
                reached = range(HEADS) if offset in BLOCK_SCOPE else (head,)
                for target in reached:
                    self.changes[(target, offset)].append((cycle, value & WRITABLE[offset]))
        self.cycles = {key: [cycle for cycle, _ in values] for key, values in self.changes.items()}

    def at(self, head, offset, cycle):
        key = (head, offset)
        return self.changes[key][bisect_right(self.cycles[key], cycle) - 1][1]

    def next_change(self, head, offset, cycle):
        cycles = self.cycles[(head, offset)]
        index = bisect_right(cycles, cycle)
        return cycles[index] if index < len(cycles) else None


# ---------------------------------------------------------------- one head

class Head:
    """One run of a head from an enable to its stop. exact=True is the
    specification's integer arithmetic, exact=False the floating-point
    demodulator with the same structure."""

    def __init__(self, head, registers, start_cycle, reverse, exact=True):
        self.head = head
        self.regs = registers
        self.start = start_cycle
        self.reverse = bool(reverse)
        self.exact = exact
        pitch_init = registers.at(head, PITCH_INIT, start_cycle)
        self.pitch = pitch_init << 7 if exact else float(pitch_init * 128)
        self.d = initial_d(pitch_init)
        self.d_next = self.d
        self.d_switch = 0
        self.state = ST_SEARCH
        self.records = []
        self.events = []
        self.words = []
        self.trace = [(start_cycle, ST_SEARCH, self.d, self.pitch)]
        self.amplitudes = []
        self.frame_count = 0
        self.stripes = []
        self.pulses = 0
        self.now = 0
        self.quiet_until = 0
        self._search_reset()

    # time and arithmetic of the two forms
    def cycle(self, n):
        return self.start + 4 * n

    def _w23(self, value):
        return value & MASK23 if self.exact else value

    def _s23(self, value):
        return signed(value, STRIPE_W) if self.exact else value

    def _shr(self, value, shift):
        return value >> shift if self.exact else value / float(1 << shift)

    def _search_reset(self):
        self.d_due = False
        self.has_prev = False
        self.s_prev = 0
        self.history = []
        self.closed = []
        self.burst = None
        self.next_event = math.inf

    # ------------------------------------------------------------ frame logic
    def _schedule(self):
        if self.burst is not None:
            self.next_event = int((self.burst["last"] + 2 * self.pitch) // 128) + 1
        elif self.state == ST_LOCK:
            self.next_event = -int((-(self.frame_start + self.close_after)) // 128)
        else:
            self.next_event = math.inf

    def due(self):
        """Visit of the next timeout or close on time. Neither is tested in
        a visit with a stripe or in the placement visit after it."""
        return max(self.next_event, self.quiet_until, self.now)

    def fire(self, n):
        self.now = n
        if self.burst is not None:
            self._end_burst(n)
        elif self.state == ST_LOCK:
            self._close_frame(n)
        self._end_visit(n)

    def _end_visit(self, n):
        if self.d_due:
            self.d_due = False
            self._apply_d_rule(n)
        self._schedule()

    def _set_frame_windows(self):
        t = self.period
        if self.exact:
            self.windows = (-(t >> 4), t >> 3, (3 * t) >> 3, (5 * t) >> 3)
            self.close_after = t - (t >> 4)
        else:
            self.windows = (-t / 16, t / 8, 3 * t / 8, 5 * t / 8)
            self.close_after = 15 * t / 16

    def on_stripe(self, s, n):
        self.stripes.append((n, s))
        interval = self._w23(s - self.s_prev) if self.has_prev else None
        pitch = self.pitch
        longer = interval is not None and interval > pitch + self._shr(pitch, 1)
        if self.burst is not None and longer:
            self._end_burst(n)
        if not self.has_prev:
            interval = None
        if self.burst is None:
            position = None
            if self.state == ST_LOCK:
                offset = self._s23(s - self.frame_start)
                low, first, second, third = self.windows
                if offset < low or offset >= self.close_after:
                    self.frame_bad = True
                elif offset < first:
                    position = 0
                elif offset < second:
                    position = 1
                elif offset < third:
                    position = 2
                else:
                    position = 3
                if position is not None:
                    self.position_bursts[position] += 1
                    if self.position_bursts[position] > 1:
                        position = None
            self.burst = {"first": s, "last": s, "stripes": [s], "extra": False,
                          "position": position}
        else:
            self.burst["stripes"].append(s)
            self.burst["last"] = s
            if interval is not None and interval < self._shr(pitch, 1):
                self.burst["extra"] = True
                if self.burst["position"] is not None:
                    self.frame_bad = True
        if self.state == ST_SEARCH and interval is not None:
            if self.exact:
                self.history.append(min(interval >> 4, (1 << HIST_W) - 1))
            else:
                self.history.append(interval / 16.0)
            self.history = self.history[-HIST_LEN:]
            if len(self.history) == HIST_LEN:
                self.pitch = min(self.history) * 16
                self._trace(n)
        self.has_prev = True
        self.s_prev = s
        if self.state == ST_LOCK and self.burst["position"] is not None:
            self._accumulate(s)
        self.now = n
        self.quiet_until = n + 2
        self._end_visit(n)

    def _accumulate(self, s):
        burst = self.burst
        name = POSITION_NAMES[self.reverse][burst["position"]]
        size = BURST_SIZE[name]
        arrival = len(burst["stripes"])
        number = size - arrival + 1 if self.reverse else arrival
        if not 1 <= number <= size:
            self.frame_bad = True
            return
        tau = -s if self.reverse else s
        weights = WEIGHTS[(name, number)]
        for index, weight in enumerate(weights):
            if weight:
                self.acc[index] += weight * tau
        if name == "A" and number == 1:
            self.a1_time = s

    def _end_burst(self, n):
        burst = self.burst
        self.burst = None
        if self.state == ST_SEARCH:
            self.closed.append(burst)
            self.closed = self.closed[-4:]
            self.d_due = True
            self._match(n)
        else:
            if burst["position"] is not None:
                self.position_sizes[burst["position"]] = len(burst["stripes"])
                self.position_first[burst["position"]] = burst["first"]
            if burst["position"] == 3:
                self._close_frame(n)

    def _match(self, n):
        if len(self.closed) < 4 or any(burst["extra"] for burst in self.closed):
            return
        sizes = [len(burst["stripes"]) for burst in self.closed]
        if sizes != ([4, 4, 5, 5] if self.reverse else [5, 5, 4, 4]):
            return
        if self.reverse:
            c1, a1 = self.closed[1]["last"], self.closed[3]["last"]
        else:
            a1, c1 = self.closed[0]["first"], self.closed[2]["first"]
        difference = self._s23(c1 - a1)
        self.period = 2 * abs(difference)
        self.frame_start = self.closed[0]["first"] + self.period
        self._set_frame_windows()
        self.state = ST_LOCK
        self.bad_run = 0
        self.window = []
        self.since_lock = 0
        self.ignore = 0
        self._new_frame()
        self.events.append((self.cycle(n), "LOCK"))
        self._trace(n)

    def _new_frame(self):
        self.acc = [0] * len(_ACCUMULATORS)
        self.frame_bad = False
        self.position_bursts = [0, 0, 0, 0]
        self.position_sizes = [0, 0, 0, 0]
        self.position_first = [None] * 4
        self.a1_time = None

    def _apply_d_rule(self, n):
        new = d_rule(self.d_next, self.pitch)
        if new != self.d_next:
            self.d_next = new
            self.d_switch = n + D_LATENCY
            self._trace(n)

    def _trace(self, n):
        self.trace.append((self.cycle(n), self.state, self.d_next, self.pitch))

    def _close_frame(self, n):
        cycle = self.cycle(n)
        names = POSITION_NAMES[self.reverse]
        good = not self.frame_bad and all(
            self.position_bursts[p] == 1 and self.position_sizes[p] == BURST_SIZE[names[p]]
            for p in range(4))
        n1, d1, n2, d2, lpos, s8 = self.acc
        if self.exact:
            n1, d1, n2, d2, s8 = (value & MASK_ACC for value in (n1, d1, n2, d2, s8))
            lpos = signed(lpos, ACC_W)
        pitch_before = self.pitch
        if good:
            self.period = self._shr(d1, 1)
            self.frame_start = self.position_first[0] + self.period
            mean = self._shr(s8, 3)
            if self.exact:
                self.pitch = (self.pitch + ((mean - self.pitch) >> 1)) & MASK_PITCH
            else:
                self.pitch = self.pitch + (mean - self.pitch) / 2.0
            self.bad_run = 0
        else:
            self.frame_start = self.frame_start + self.period
            self.bad_run += 1
        self._set_frame_windows()

        k = signed(self.regs.at(self.head, PES_K, cycle), 16)
        r0 = self.regs.at(self.head, PES_R0, cycle)
        frame_cfg = self.regs.at(self.head, FRAME_CFG, cycle)
        loss_count = max(1, field(frame_cfg, C["F_SRV_LOSS_COUNT_LSB"], 4))
        lpos_thr = field(frame_cfg, C["F_SRV_LPOS_THR_LSB"], C["SRV_LPOS_THR_W"])
        valid1 = good and n1 < d1
        valid2 = good and n2 < d2
        pes = [0, 0]
        pos = [None, None]
        for index, (num, den, valid) in enumerate(((n1, d1, valid1), (n2, d2, valid2))):
            if not valid:
                continue
            if self.exact:
                ratio = (num << RATIO_W) // den
                pes[index] = sat(((ratio - r0) * k) >> 12, PES_W)
                pos[index] = pes[index] / 256.0
            else:
                ratio = num / den * (1 << RATIO_W)
                pos[index] = (ratio - r0) * k / 4096.0 / 256.0
        if good:
            speed = min(d1 >> 7, (1 << SPEED_W) - 1) if self.exact else d1 / 128.0
        else:
            speed = 0
        bit = good and lpos > 0
        erased = (not good) or abs(lpos) < self._shr(pitch_before * lpos_thr, 6)
        loss = (not good) and self.bad_run >= loss_count
        value = record_word(self.head, self.frame_count, pes[0], pes[1],
                            int(speed) if self.exact else 0, valid1, valid2, bit, erased,
                            not good, not loss)
        a1_cycle = None if self.a1_time is None else self.start + 4 * self.a1_time / 128.0
        self.records.append(Record(cycle, value, self.frame_count & 0xFF, pes[0], pes[1], valid1,
                                   valid2, speed, bit, erased, not good, not loss, a1_cycle,
                                   pos[0], pos[1], (n1, d1, n2, d2, lpos, s8)))
        self.frame_count += 1
        self.events.append((cycle, EVT_FRAME))
        if not good:
            self.events.append((cycle, EVT_BAD))
        self._lpos(cycle, bit, erased)
        self._new_frame()
        if loss:
            self.events.append((cycle, EVT_LOSS))
            self.state = ST_SEARCH
            self._search_reset()
        self.d_due = True
        self._trace(n)

    def _lpos(self, cycle, bit, erased):
        self.window.append((int(bit), bool(erased)))
        self.window = self.window[-LPOS_BITS:]
        self.since_lock += 1
        if self.ignore:
            self.ignore -= 1
            return
        if self.since_lock < LPOS_BITS:
            return
        sync = self.regs.at(self.head, SYNC, cycle)
        bits = [b for b, _ in self.window]
        flags = [e for _, e in self.window]
        if self.reverse:
            head_bits, head_flags = bits[WORD_W:], flags[WORD_W:]
            expected = [(sync >> i) & 1 for i in range(SYNC_W)]
            data_bits, data_flags = bits[:WORD_W], flags[:WORD_W]
            data = sum(bit << i for i, bit in enumerate(data_bits))
            erased_bits = sum(int(flag) << i for i, flag in enumerate(data_flags))
        else:
            head_bits, head_flags = bits[:SYNC_W], flags[:SYNC_W]
            expected = [(sync >> (SYNC_W - 1 - i)) & 1 for i in range(SYNC_W)]
            data_bits, data_flags = bits[SYNC_W:], flags[SYNC_W:]
            data = sum(bit << (WORD_W - 1 - i) for i, bit in enumerate(data_bits))
            erased_bits = sum(int(flag) << (WORD_W - 1 - i) for i, flag in enumerate(data_flags))
        if head_bits != expected or sum(head_flags) > 1:
            return
        erased_word = any(data_flags)
        self.words.append(Word(cycle, data, erased_word, erased_bits))
        self.events.append((cycle, EVT_WORD))
        if erased_word:
            self.events.append((cycle, EVT_ERASED))
        self.ignore = LPOS_BITS - 1

    # ------------------------------------------------------ samples to stripes
    def _prepare(self, samples, probes):
        u = self._condition(np.asarray(samples))
        kind = np.int64 if self.exact else np.float64
        self.prefix = np.concatenate(([0], np.cumsum(u, dtype=kind))).astype(kind)
        self.probe_ranges = sorted(((first - self.start) // 4, (last - self.start) // 4)
                                   for first, last in probes)
        amp_init = self.regs.at(self.head, AMP_INIT, self.start)
        self.open_time = None
        return amp_init << AMP_FRAC if self.exact else float(amp_init)

    def _detect_at(self, n):
        """DETECT fields seen by a window ending at sample n, and the first
        sample that sees a later write."""
        cycle = self.cycle(n)
        fields = detect_fields(self.regs.at(self.head, DETECT, cycle))
        following = self.regs.next_change(self.head, DETECT, cycle)
        limit = math.inf if following is None else (following - self.start + 3) // 4
        return fields, limit

    def _pulse(self, polarity, before, centre, after, end, d):
        """Pulse on the filtered sample centre of the window before the one
        ending at sample end, and the stripe pairing."""
        self.pulses += 1
        width = 1 << d
        p = before - after
        q = before - 2 * centre + after
        previous = end - width
        if self.exact:
            p, q = int(p), int(q)
            fraction = (32 * abs(p)) // abs(q)
            if (p < 0) != (q < 0):
                fraction = -fraction
            t = (previous << 6) - ((width - 1) << 5) + fraction * width
        else:
            t = 64.0 * (previous - (width - 1) / 2.0 + float(p) / (2.0 * float(q)) * width)
        if (polarity > 0) != self.reverse:
            self.open_time = t
            return
        opened = self.open_time
        self.open_time = None
        if opened is None:
            return
        spread = t - opened
        if self.state != ST_LOCK:
            limit = SEARCH_PAIRING << 6
        elif self.exact:
            limit = (3 * (self.pitch >> 7)) << 4
        else:
            limit = 3.0 * self.pitch / 8.0
        if self.exact:
            spread &= MASK22
        if spread <= limit:
            self.on_stripe((opened << 1) + spread if self.exact else opened + t, end)

    def _finish(self, amplitude):
        self.d = self.d_next
        self.amplitude = amplitude
        del self.prefix
        return self

    def run(self, samples, probes=(), chunk=4096):
        """Runs the head over its samples (one per head slot from the start
        cycle). probes are (first, last) cycle ranges in which the amplitude
        is traced. The filtered samples, amplitudes and extremum tests of up
        to chunk windows are formed at once, and the windows after a change
        of D are formed again."""
        amplitude = self._prepare(samples, probes)
        prefix = self.prefix
        total = len(prefix) - 1
        exact = self.exact
        history = []
        start = 0
        d = self.d
        while True:
            if self.d_next != d and start >= self.d_switch:
                d = self.d_next
                history = []
            width = 1 << d
            count = min(chunk, (total - start) // width)
            if count <= 0:
                break
            if self.d_next != d:
                count = min(count, -((start - self.d_switch) // width))
            fields, limit = self._detect_at(start + width - 1)
            if limit < math.inf:
                count = max(1, min(count, (limit - start) // width))
            ends = start + width * np.arange(1, count + 1) - 1
            sums = prefix[ends + 1] - prefix[ends + 1 - width]
            y = (sums << (3 - d)) if exact else sums * (8.0 / width)
            after = self._amplitudes(y, amplitude, fields.amp_decay)
            before = np.concatenate(([amplitude], after[:-1]))
            if exact:
                threshold = np.maximum(fields.thr_min,
                                       ((before >> AMP_FRAC) * fields.thr_frac) >> 4)
            else:
                threshold = np.maximum(fields.thr_min, before * fields.thr_frac / 16.0)
            known = len(history)
            extended = np.concatenate((np.array(history, dtype=y.dtype), y))
            tested = np.arange(max(0, 2 - known), count)
            centre = extended[known + tested - 1]
            left = extended[known + tested - 2]
            right = extended[known + tested]
            level = threshold[tested]
            positive = (centre > level) & (centre > left) & (centre >= right)
            negative = (centre < -level) & (centre < left) & (centre <= right)
            # a change of D keeps the old D for the windows that start before
            # its switch sample, and the rest of the chunk is formed again
            used = [count]

            def fire_until(last):
                while self.due() <= min(last, int(ends[used[0] - 1])):
                    changed = self.d_next != d
                    self.fire(self.due())
                    if not changed and self.d_next != d:
                        used[0] = min(used[0], max(1, -((start - self.d_switch) // width)))

            for index in np.nonzero(positive | negative)[0]:
                window = int(tested[index])
                end = int(ends[window])
                fire_until(end - 1)
                if window >= used[0]:
                    break
                self._pulse(1 if positive[index] else -1, left[index], centre[index],
                            right[index], end, d)
                if self.d_next != d and window < used[0]:
                    used[0] = min(used[0], max(window + 1, -((start - self.d_switch) // width)))
                fire_until(end)
            fire_until(int(ends[-1]))
            used = used[0]
            self._trace_amplitude(ends[:used], after[:used])
            amplitude = after[used - 1]
            amplitude = int(amplitude) if exact else float(amplitude)
            start = int(ends[used - 1]) + 1
            history = [value for value in extended[:known + used][-2:]]
        return self._finish(amplitude)

    def _amplitudes(self, y, amplitude, decay):
        """Peak-amplitude tracker after each filtered sample."""
        out = []
        append = out.append
        if self.exact:
            for magnitude in (np.abs(y) << AMP_FRAC).tolist():
                if magnitude > amplitude:
                    amplitude += (magnitude - amplitude) >> 2
                else:
                    amplitude -= amplitude >> decay
                append(amplitude)
            return np.array(out, dtype=np.int64)
        gain = 1.0 / (1 << decay)
        for magnitude in np.abs(y).tolist():
            if magnitude > amplitude:
                amplitude += (magnitude - amplitude) / 4.0
            else:
                amplitude -= amplitude * gain
            append(amplitude)
        return np.array(out)

    def _trace_amplitude(self, ends, amplitudes):
        for first, last in self.probe_ranges:
            chosen = (ends >= first) & (ends <= last)
            for end, amplitude in zip(ends[chosen].tolist(), amplitudes[chosen].tolist()):
                self.amplitudes.append((self.cycle(end), amplitude))

    def run_reference(self, samples, probes=()):
        """The same as run, one window at a time (the check of run)."""
        amplitude = self._prepare(samples, probes)
        prefix = self.prefix.tolist()
        total = len(prefix) - 1
        exact = self.exact
        fields, cfg_limit = self._detect_at(0)
        y1 = y2 = 0
        filled = 0
        start = 0
        d = self.d
        while True:
            width = 1 << d
            end = start + width - 1
            if end >= total:
                break
            while self.due() < end:
                self.fire(self.due())
            if end >= cfg_limit:
                fields, cfg_limit = self._detect_at(end)
            if exact:
                y = (prefix[end + 1] - prefix[start]) << (3 - d)
            else:
                y = (prefix[end + 1] - prefix[start]) * (8.0 / width)
            if filled >= 2:
                if exact:
                    threshold = max(fields.thr_min,
                                    ((amplitude >> AMP_FRAC) * fields.thr_frac) >> 4)
                else:
                    threshold = max(fields.thr_min, amplitude * fields.thr_frac / 16.0)
                if y1 > threshold and y1 > y2 and y1 >= y:
                    self._pulse(1, y2, y1, y, end, d)
                elif y1 < -threshold and y1 < y2 and y1 <= y:
                    self._pulse(-1, y2, y1, y, end, d)
            if exact:
                magnitude = abs(y) << AMP_FRAC
                if magnitude > amplitude:
                    amplitude += (magnitude - amplitude) >> 2
                else:
                    amplitude -= amplitude >> fields.amp_decay
            else:
                magnitude = abs(y)
                if magnitude > amplitude:
                    amplitude += (magnitude - amplitude) / 4.0
                else:
                    amplitude -= amplitude / float(1 << fields.amp_decay)
            y2, y1 = y1, y
            filled += 1
            for first, last in self.probe_ranges:
                if first <= end <= last:
                    self.amplitudes.append((self.cycle(end), amplitude))
            while self.due() <= end:
                self.fire(self.due())
            start = end + 1
            if self.d_next != d and start >= self.d_switch:
                d = self.d_next
                filled = 0
        return self._finish(amplitude)

    def _condition(self, samples):
        """DC removal of every sample, with DC_SHIFT as it stands per sample."""
        head = self.head
        count = len(samples)
        values = samples.astype(np.int64).tolist()
        out = [0] * count if self.exact else [0.0] * count
        estimate = 0 if self.exact else 0.0
        index = 0
        while index < count:
            cycle = self.cycle(index)
            shift = detect_fields(self.regs.at(head, DETECT, cycle)).dc_shift
            following = self.regs.next_change(head, DETECT, cycle)
            stop = count
            if following is not None:
                stop = min(count, max(index + 1, (following - self.start + 3) // 4))
            if shift == 0:
                if self.exact:
                    offset = estimate >> 8
                    out[index:stop] = [value - offset for value in values[index:stop]]
                else:
                    out[index:stop] = [value - estimate for value in values[index:stop]]
            elif self.exact:
                for position in range(index, stop):
                    value = values[position]
                    out[position] = value - (estimate >> 8)
                    estimate += ((value << 8) - estimate) >> shift
            else:
                gain = 1.0 / (1 << shift)
                for position in range(index, stop):
                    value = values[position]
                    out[position] = value - estimate
                    estimate += (value - estimate) * gain
            index = stop
        return np.array(out, dtype=np.int64 if self.exact else np.float64)


# ------------------------------------------------------------------- a test

Run = namedtuple("Run", "head start stop reverse")


def head_runs(cycles, registers, frame_cycles=(), resets=()):
    """Enable intervals of every head: (head, first sample cycle, stop cycle,
    reverse). A realigning servo_frame restarts every enabled head."""
    # slot 0 is expected in cycle 0 and in the first cycle out of every reset
    realigns = []
    phase = 0
    releases = sorted(release for _, release in resets)
    for cycle in sorted(frame_cycles):
        while releases and releases[0] <= cycle:
            phase = releases.pop(0) % 4
        if (cycle - phase) % 4:
            realigns.append((cycle, cycle % 4))
        phase = cycle % 4
    events = []
    for cycle, head, offset, value in registers.writes:
        if offset == CTRL:
            events.append((cycle, 1, head, value))
    for cycle, new_phase in realigns:
        events.append((cycle, 0, None, new_phase))
    for assert_cycle, _ in resets:
        events.append((assert_cycle, -1, None, None))
    events.sort(key=lambda item: (item[0], item[1]))
    runs = []
    phase = 0
    active = {}
    last_sample = {}

    def first_slot(head, cycle):
        return cycle + ((head + phase - cycle) % 4)

    def stop(head, cycle):
        start, reverse = active.pop(head)
        if cycle > start:
            runs.append(Run(head, start, cycle, reverse))
            last_sample[head] = start + 4 * ((cycle - 1 - start) // 4)

    for cycle, kind, head, value in events:
        if kind == -1:
            for running in list(active):
                stop(running, cycle)
            last_sample.clear()
        elif kind == 0:
            phase = value
            for running in list(active):
                stop(running, cycle)
                ctrl = registers.at(running, CTRL, cycle)
                active[running] = (first_slot(running, cycle + 4), (ctrl >> 1) & 1)
        else:
            enable = value & 1
            if enable and head not in active:
                # a head that took its sample before a disable shorter than
                # its slot distance skips one more sample
                first = first_slot(head, cycle)
                if last_sample.get(head) == first - 4:
                    first += 4
                active[head] = (first, (value >> 1) & 1)
            elif not enable and head in active:
                stop(head, cycle)
    for running in list(active):
        stop(running, cycles)
    return sorted(runs, key=lambda run: (run.head, run.start))


class HeadResult:
    def __init__(self, head):
        self.head = head
        self.runs = []

    @property
    def records(self):
        return [record for run in self.runs for record in run.records]

    @property
    def events(self):
        return [event for run in self.runs for event in run.events]

    @property
    def words(self):
        return [word for run in self.runs for word in run.words]

    def counts(self):
        """Events of the head by name, over every run."""
        totals = {name: 0 for name in EVENT_NAMES.values()}
        for _, kind in self.events:
            if kind in EVENT_NAMES:
                totals[EVENT_NAMES[kind]] += 1
        return totals


def run_model(samples, writes, frame_cycles=(), resets=(), exact=True, probes=(), heads=None):
    """Runs every head of a test. samples holds one servo_sample per cycle
    from cycle 0, writes are (cycle, head, offset, value) with the first
    cycle that sees the write. Returns (HeadResult per head, Registers)."""
    samples = np.asarray(samples)
    registers = Registers(writes, resets)
    results = {head: HeadResult(head) for head in range(HEADS)}
    for run in head_runs(len(samples), registers, frame_cycles, resets):
        if heads is not None and run.head not in heads:
            continue
        engine = Head(run.head, registers, run.start, run.reverse, exact=exact)
        engine.stop = run.stop
        engine.run(samples[run.start:run.stop:4], probes=probes)
        results[run.head].runs.append(engine)
    return results, registers


# ------------------------------------------------------- end-of-test registers

def expected_register(results, registers, head, offset, cycle, latency=256, lo_read=None):
    """(mask, values) that a read of (head, offset) returning the value of
    cycle may give under mask, or None where the model does not predict the
    register. Every event or state change within latency cycles before the
    read may or may not be in the value yet. A Block register gives the same
    answer for every head. SRV_LAST_HI is predicted only from the SRV_LAST_LO
    read that set its hold, given as lo_read = (cycle, value)."""
    result = results[head]
    released = _released(registers, cycle)
    runs = [run for run in result.runs if released <= run.start <= cycle]
    late = cycle - latency
    full = 0xFFFFFFFF

    if offset in WRITABLE:
        return full, {registers.at(head, offset, cycle)}

    if COUNT_BASE <= offset < COUNT_BASE + 4 * NUM_COUNTS:
        index = (offset - COUNT_BASE) // 4
        if index == EVT_OVERFLOW:
            return None
        sure, maybe = _since_write(results, registers, None, offset, cycle, index, latency)
        return full, {min(CNT_MAX, count) for count in range(sure, maybe + 1)}

    if offset == IRQ_STATUS:
        mask = 0
        values = {0}
        for index, bit in IRQ_BIT.items():
            if index == EVT_OVERFLOW:
                continue
            mask |= 1 << bit
            sure, maybe = _since_write(results, registers, head, offset, cycle, index, latency,
                                       bit)
            options = {1 << bit} if sure else ({0, 1 << bit} if maybe else {0})
            values = {value | option for value in values for option in options}
        return mask, values

    if offset == LAST_LO:
        return full, {value & 0xFFFFFFFF for value in last_records(results, registers, cycle,
                                                                    latency)}

    if offset == LAST_HI:
        if lo_read is None:
            return None
        lo_cycle, lo_value = lo_read
        if _released(registers, lo_cycle) != released:
            return None
        held = last_records(results, registers, lo_cycle, latency)
        chosen = [value for value in held if value & 0xFFFFFFFF == lo_value] or held
        return full, {value >> 32 for value in chosen}

    if offset == LPOS_WORD:
        value = 0
        history = []
        for run in runs:
            value &= ~(1 << 29)
            history.append((run.start, value))
            for c, data, erased, _ in run.words:
                value = data | (int(erased) << 28) | (1 << 29)
                history.append((c, value))
        settled = [v for c, v in history if c < late]
        options = {settled[-1] if settled else 0}
        options |= {v for c, v in history if late <= c < cycle}
        return full, options

    # a disabled head reads 0 in both from cycle S + 2 of the write on
    active = runs[-1] if runs and runs[-1].stop > cycle else None
    if offset in (PITCH, STATUS) and active is None:
        return full, {0}
    if offset == PITCH:
        return full, {int(pitch) & MASK_PITCH for _, _, pitch in _states(active, cycle, late)}

    if offset == STATUS:
        amplitudes = [a for c, a in active.amplitudes if late <= c < cycle]
        before = [a for c, a in active.amplitudes if c < late]
        if before:
            amplitudes.append(before[-1])
        if not amplitudes:
            return None
        values = set()
        for state, d, _ in _states(active, cycle, late):
            for amplitude in amplitudes:
                values.add(state | (d << 2) | (int(active.reverse) << 4)
                           | (((int(amplitude) >> AMP_FRAC) & 0xFFF) << 16))
        return full, values
    return None


def last_records(results, registers, cycle, latency=256):
    """64-bit values that the last record register may hold in cycle: the
    last record of any head made latency cycles before, or any made since,
    and 0 before the first record after a reset."""
    released = _released(registers, cycle)
    made = sorted((record.cycle, record.value) for result in results.values()
                  for run in result.runs if released <= run.start <= cycle
                  for record in run.records if record.cycle < cycle)
    settled = [value for c, value in made if c < cycle - latency]
    options = {settled[-1] if settled else 0}
    options |= {value for c, value in made if c >= cycle - latency}
    return options


def _released(registers, cycle):
    return max([release for release in registers.releases if release <= cycle], default=-1)


def _since_write(results, registers, head, offset, cycle, index, latency, bit=None):
    """(sure, maybe): how many events of one kind a counter or status bit
    holds in cycle at least and at most. The events are those of every head
    (head None, the Block counters) or of one head (its status bits), after
    the last write that cleared the register and the last reset. A write
    logged in cycle w takes effect at the edge that ends w - 1, and an event
    of that cycle wins. The design raises an event up to latency cycles after
    the model's cycle, so an event near the read or before the write may be
    on either side of it."""
    released = _released(registers, cycle)
    cleared = [c for c, h, o, value in registers.writes
               if (head is None or h == head) and o == offset and released <= c <= cycle
               and (bit is None or (value >> bit) & 1)]
    heads = range(HEADS) if head is None else (head,)
    times = [c for h in heads for run in results[h].runs if released <= run.start <= cycle
             for c, kind in run.events if kind == index and c < cycle]
    if cleared:
        after = cleared[-1] - 1
        sure = [c for c in times if c >= after and c < cycle - latency]
        maybe = [c for c in times if c >= after - latency]
    else:
        sure = [c for c in times if c < cycle - latency]
        maybe = times
    return len(sure), len(maybe)


def _states(run, cycle, late):
    settled = [entry for entry in run.trace if entry[0] < late]
    chosen = [settled[-1]] if settled else [run.trace[0]]
    chosen += [entry for entry in run.trace if late <= entry[0] < cycle]
    return {(state, d, pitch) for _, state, d, pitch in chosen}
