#!/usr/bin/env python3
"""Case writer of the servo frame testbench: stripe times from the servo format and a model of the frame chapter."""

import argparse
import math
import random
from dataclasses import dataclass, field
from pathlib import Path

HEADS = 4
MOD = 1 << 23
COUNT_MOD = 1 << 16
PITCH_MOD = 1 << 21
OFF, SEARCH, LOCK = 0, 1, 2
SAMPLE_RATE = 83.333333e6
FRAME_UM = 200.0
TAN = math.tan(math.radians(6.0))
D0 = 50.0
STRIPE_UM = 5.0
LPOS_SHIFT = 0.25
NOMINAL = {0: 5, 1: 5, 2: 4, 3: 4}
BURST_BASE = {0: 0.0, 1: D0, 2: 100.0, 3: 100.0 + D0}
SYNC = 0xE8


def signed(value, bits=23):
    value %= 1 << bits
    return value - (1 << bits) if value >> (bits - 1) else value


def d_init(pitch_init):
    if pitch_init < 80:
        return 0
    if pitch_init < 160:
        return 1
    if pitch_init < 320:
        return 2
    return 3


@dataclass
class HeadConfig:
    reverse: int = 0
    pitch_init: int = 104
    loss_count: int = 4
    lpos_thr: int = 12
    sync: int = SYNC


class FrameHead:
    """One head of the frame chapter, visit by visit, in the chapter's order."""

    def __init__(self, config):
        self.cfg = config
        self.state = OFF
        self.d = d_init(config.pitch_init)
        self.p = config.pitch_init << 7
        self.lpos_count = 0
        self.window = []
        self.drop_history()

    def drop_history(self):
        self.have_last = False
        self.s_last = 0
        self.open = False
        self.size = 0
        self.extra = False
        self.first = 0
        self.pending = False
        self.intervals = []
        self.bursts = []

    def disable(self):
        self.state = OFF
        self.d = d_init(self.cfg.pitch_init)
        self.p = self.cfg.pitch_init << 7
        self.drop_history()

    def enable(self):
        self.disable()
        self.state = SEARCH

    def tau(self, s):
        return (-s) % MOD if self.cfg.reverse else s

    def kind(self, position):
        return 3 - position if self.cfg.reverse else position

    def new_frame(self):
        self.seen = set()
        self.done = set()
        self.bad = False
        self.bval = False
        self.bpos = 0
        self.stripes = {}

    # ------------------------------------------------------------ SEARCH

    def search_burst_end(self):
        self.bursts.append((self.size, self.extra, self.first, self.s_last))
        self.bursts = self.bursts[-4:]
        if len(self.bursts) < 4:
            return
        pattern = (4, 4, 5, 5) if self.cfg.reverse else (5, 5, 4, 4)
        if tuple(b[0] for b in self.bursts) != pattern or any(b[1] for b in self.bursts):
            return
        if self.cfg.reverse:
            a1, c1 = self.bursts[3][3], self.bursts[1][3]
        else:
            a1, c1 = self.bursts[0][2], self.bursts[2][2]
        self.t = (2 * (self.tau(c1) - self.tau(a1))) % MOD
        self.f = (self.bursts[0][2] + self.t) % MOD
        self.f0 = 0
        self.run = 0
        self.state = LOCK
        self.new_frame()

    # -------------------------------------------------------------- LOCK

    def edges(self):
        t = self.t
        return -(t >> 4), t >> 3, (3 * t) >> 3, (5 * t) >> 3, t - (t >> 4)

    def place(self):
        early, e1, e2, e3, late = self.edges()
        offset = signed(self.first - self.f)
        if offset < early or offset >= late:
            self.bad = True
            self.bval = False
            return
        position = 0 if offset < e1 else 1 if offset < e2 else 2 if offset < e3 else 3
        if position in self.seen:
            self.bad = True
            self.bval = False
            return
        self.seen.add(position)
        self.bval = True
        self.bpos = position
        if position == 0:
            self.f0 = self.first
        kind = self.kind(position)
        number = NOMINAL[kind] if self.cfg.reverse else 1
        self.stripes[(kind, number)] = self.tau(self.first)

    def lock_join(self, s):
        if not self.bval:
            return
        kind = self.kind(self.bpos)
        size = NOMINAL[kind]
        if self.size > size:
            self.bad = True
            return
        if self.extra:
            self.bad = True
        number = size - self.size + 1 if self.cfg.reverse else self.size
        self.stripes[(kind, number)] = self.tau(s)

    def lock_burst_end(self):
        if not self.bval:
            return False
        if self.size == NOMINAL[self.kind(self.bpos)] and not self.extra:
            self.done.add(self.bpos)
        return self.bpos == 3

    def sums(self):
        x = self.stripes
        a = [x[(0, i)] for i in range(1, 6)]
        b = [x[(1, i)] for i in range(1, 6)]
        c = [x[(2, i)] for i in range(1, 5)]
        d = [x[(3, i)] for i in range(1, 5)]
        n1 = sum(b[i] - a[i] for i in range(4)) % MOD
        d1 = (2 * (c[0] - a[0]) + 2 * (c[2] - a[2])) % MOD
        n2 = sum(d[i] - c[i] for i in range(4)) % MOD
        d2 = (2 * (d[0] - b[0]) + 2 * (d[2] - b[2])) % MOD
        lsum = signed(2 * (a[3] - a[1]) + 2 * (b[3] - b[1]) - (a[4] - a[0]) - (b[4] - b[0]))
        s8 = ((a[4] - a[0]) + (b[4] - b[0])) % MOD
        return n1, d1, n2, d2, lsum, s8

    def close(self, visit, closes):
        good = self.done == {0, 1, 2, 3} and not self.bad
        loss = False
        if good:
            n1, d1, n2, d2, lsum, s8 = self.sums()
            bit = 1 if lsum > 0 else 0
            erased = 1 if abs(lsum) < (self.p * self.cfg.lpos_thr) >> 6 else 0
            self.t = d1 >> 1
            self.f = (self.f0 + self.t) % MOD
            self.p = (self.p + (((s8 >> 3) - self.p) >> 1)) % PITCH_MOD
            self.run = 0
        else:
            n1 = d1 = n2 = d2 = None
            bit, erased = 0, 1
            self.f = (self.f + self.t) % MOD
            self.run = min(self.run + 1, 15)
            if self.run >= max(self.cfg.loss_count, 1):
                loss = True
                self.state = SEARCH
        self.new_frame()
        closes.append([visit, int(not good), int(self.state == LOCK), int(loss), n1, d1, n2, d2, bit, erased])
        return loss

    # ------------------------------------------------------------- visit

    def visit(self, visit, n, stripe, closes):
        """One visit at count n, with a stripe time or None; returns True if a frame closed."""
        placement = self.pending
        self.pending = False
        if placement and self.state == LOCK:
            self.place()
        ended_in_search = False
        closed = False
        loss = False
        start_lock = self.state == LOCK
        if stripe is not None:
            p = self.p
            interval = (stripe - self.s_last) % MOD
            new_burst = not self.open or interval > p + (p >> 1)
            searching = self.state == SEARCH
            if new_burst:
                if self.open:
                    if self.state == SEARCH:
                        ended_in_search = True
                        self.search_burst_end()
                    elif self.lock_burst_end():
                        loss = self.close(visit, closes)
                        closed = True
                self.open = True
                self.size = 1
                self.extra = False
                self.first = stripe
                self.pending = True
                if self.state == LOCK:
                    self.bval = False
            else:
                self.size = min(self.size + 1, 7)
                if interval < p >> 1:
                    self.extra = True
                if self.state == LOCK:
                    self.lock_join(stripe)
            # the stripe that takes the head into LOCK gives no interval
            if searching and self.state == SEARCH and self.have_last:
                self.intervals = (self.intervals + [min(interval >> 4, 0xFFFF)])[-8:]
                if len(self.intervals) == 8:
                    self.p = min(self.intervals) << 4
            self.s_last = stripe
            self.have_last = True
        elif not placement:
            if self.open and (((n << 7) - self.s_last) % MOD) > 2 * self.p:
                self.open = False
                if self.state == SEARCH:
                    ended_in_search = True
                    self.search_burst_end()
                elif self.lock_burst_end():
                    loss = self.close(visit, closes)
                    closed = True
            if start_lock and self.state == LOCK and not closed and not self.open:
                _, _, _, _, late = self.edges()
                if signed((n << 7) - self.f) >= late:
                    loss = self.close(visit, closes)
                    closed = True
        if loss:
            self.drop_history()
        if ended_in_search or closed:
            scaled = (self.p >> 7) >> self.d
            if self.d < 3 and scaled >= 80:
                self.d += 1
            elif self.d > 0 and scaled < 32:
                self.d -= 1
        return closed

    def lpos(self, visit, closed, words):
        """The LPOS framer after a visit."""
        if closed:
            last = self.last_close
            self.window = (self.window + [(last[8], last[9])])[-36:]
            self.lpos_count += 1
            if self.lpos_count >= 36:
                bits = [b for b, _ in self.window]
                erasures = [e for _, e in self.window]
                sync = [(self.cfg.sync >> (7 - i)) & 1 for i in range(8)]
                if self.cfg.reverse:
                    found = bits[28:] == sync[::-1] and not any(erasures[28:])
                    data_bits = bits[:28][::-1]
                    data_erased = erasures[:28]
                else:
                    found = bits[:8] == sync and not any(erasures[:8])
                    data_bits = bits[8:]
                    data_erased = erasures[8:]
                if found:
                    data = 0
                    for bit in data_bits:
                        data = (data << 1) | bit
                    words.append([visit, int(any(data_erased)), data])
                    self.lpos_count = 0
        if self.state != LOCK:
            self.lpos_count = 0


# ------------------------------------------------------------------ format


@dataclass
class Tape:
    """Stripe events of one head: what the pulse unit would send."""

    frames: int = 80
    speed: float = 12.0
    speed_step: float = 0.0
    reverse: int = 0
    y: float = 0.0
    y_step: float = 0.0
    lpos_data: list = field(default_factory=list)
    missing: set = field(default_factory=set)
    extra: set = field(default_factory=set)
    missing_stripes: set = field(default_factory=set)
    dropout: tuple = ()
    noise: float = 0.0
    fakes: list = field(default_factory=list)
    clusters: float = 0.0
    start: float = 900.0
    jitter: float = 0.15
    sync: int = SYNC


def lpos_bits(tape):
    bits = []
    words = tape.lpos_data or [0x5A5A5A5]
    while len(bits) < tape.frames:
        for word in words:
            bits += [(tape.sync >> (7 - i)) & 1 for i in range(8)]
            bits += [(word >> (27 - i)) & 1 for i in range(28)]
    return bits[: tape.frames]


def stripe_events(tape, rng):
    """(time in samples, frame, burst, stripe) of every stripe, in arrival order."""
    bits = lpos_bits(tape)
    stripes = []
    for frame in range(tape.frames):
        y = tape.y + tape.y_step * frame
        bit = bits[frame]
        for burst in range(4):
            if (frame, burst) in tape.missing:
                continue
            for i in range(1, NOMINAL[burst] + 1):
                if (frame, burst, i) in tape.missing_stripes:
                    continue
                x = BURST_BASE[burst] + STRIPE_UM * (i - 1) + (y * TAN if burst in (0, 2) else -y * TAN)
                if burst < 2 and i in (2, 4):
                    move = LPOS_SHIFT if (i == 4) == (bit == 1) else -LPOS_SHIFT
                    x += move
                stripes.append((FRAME_UM * frame + x, frame, burst, i))
                if (frame, burst, i) in tape.extra:
                    stripes.append((FRAME_UM * frame + x + 1.6, frame, burst, i))
    if tape.dropout:
        stripes = [s for s in stripes if not tape.dropout[0] <= s[1] < tape.dropout[1]]
    # bursts that the format does not have, (frame, start in um, stripes)
    for frame, start, count in tape.fakes:
        for i in range(count):
            stripes.append((FRAME_UM * frame + start + STRIPE_UM * i, frame, -1, 0))
    # spurious stripes alone and in dense clusters, anywhere on the tape
    span = FRAME_UM * tape.frames
    for _ in range(int(tape.noise * tape.frames)):
        x = rng.uniform(0, span)
        stripes.append((x, int(x // FRAME_UM), -1, 0))
    for _ in range(int(tape.clusters * tape.frames)):
        x = rng.uniform(0, span)
        for _ in range(rng.randint(2, 9)):
            stripes.append((x, int(x // FRAME_UM), -1, 0))
            x += rng.uniform(0.3, 3.0)
    # time along the tape, frame by frame at its own speed
    order = sorted(stripes, key=lambda s: -s[0] if tape.reverse else s[0])
    events = []
    for position, frame, burst, i in order:
        k = tape.frames - 1 - frame if tape.reverse else frame
        run = FRAME_UM * tape.frames - position if tape.reverse else position
        elapsed = 0.0
        for j in range(k):
            elapsed += FRAME_UM * SAMPLE_RATE / ((tape.speed + tape.speed_step * j) * 1e6)
        into = run - FRAME_UM * k
        elapsed += into * SAMPLE_RATE / ((tape.speed + tape.speed_step * k) * 1e6)
        time = tape.start + elapsed + rng.uniform(-tape.jitter, tape.jitter)
        events.append((time, frame, burst, i))
    return events


def head_stimulus(tape, rng, enable_visit):
    """Visits (global index) of the stripes of one head, with their times in samples from its enable."""
    stripes = []
    last_visit = -10
    for time, *_ in stripe_events(tape, rng):
        visit = enable_visit + int(math.floor(time)) + rng.choice((2, 3, 4))
        if visit < last_visit + 2:
            visit = last_visit + 2
        stripes.append((visit, time))
        last_visit = visit
    return stripes


# ---------------------------------------------------------------- scenarios


def scenario(name, rng):
    """Four heads: config, tape, enable windows (global visits), single-visit restarts."""
    heads = []
    for h in range(HEADS):
        heads.append({"config": HeadConfig(), "tape": Tape(), "enable": 4 + 3 * h, "off": [], "restart": []})
    if name == "basic":
        setups = [(0, 12.0, 100), (1, 12.0, 100), (0, 6.0, 50), (1, 3.0, 25)]
        for h, (reverse, speed, frames) in enumerate(setups):
            heads[h]["config"].reverse = reverse
            heads[h]["tape"] = Tape(frames=frames, speed=speed, reverse=reverse, y=[0.0, 12.0, -25.0, 38.0][h],
                                    lpos_data=[rng.getrandbits(28) for _ in range(3)])
    elif name == "missing":
        for h in range(HEADS):
            reverse = h & 1
            heads[h]["config"].reverse = reverse
            heads[h]["tape"] = Tape(frames=60, speed=[12.0, 11.0, 10.0, 9.0][h], reverse=reverse, y=-10.0 + 7 * h)
        # a missing burst of each kind, in both directions
        for h in (0, 1):
            heads[h]["tape"].missing = {(12, 0), (20, 1), (28, 2), (36, 3)}
        # an extra stripe, and a missing stripe
        heads[2]["tape"].extra = {(15, 0, 3), (25, 2, 2), (35, 1, 5)}
        heads[2]["tape"].missing_stripes = {(45, 1, 2)}
        heads[3]["tape"].extra = {(14, 3, 1), (24, 1, 2)}
        heads[3]["tape"].missing_stripes = {(34, 0, 5), (44, 2, 1)}
        # bursts ahead of the first frame that the pattern match must step
        # over: X X Y then X X Y Y forward, and X X Y then the frame in reverse
        heads[2]["tape"].start = 2500.0
        heads[2]["tape"].fakes = [(0, -130.0, 5), (0, -100.0, 5), (0, -70.0, 4)]
        heads[3]["tape"].start = 2500.0
        heads[3]["tape"].fakes = [(59, 290.0, 4), (59, 260.0, 4), (59, 225.0, 5)]
        # X X X Y Y forward and in reverse
        heads[0]["tape"].start = 2500.0
        heads[0]["tape"].fakes = [(0, -40.0, 5)]
        heads[1]["tape"].start = 2500.0
        heads[1]["tape"].fakes = [(59, 190.0, 4)]
        # the register at the true pitch, so that the bursts ahead stay apart
        for h in range(HEADS):
            heads[h]["config"].pitch_init = int(STRIPE_UM * SAMPLE_RATE / (heads[h]["tape"].speed * 1e6))
    elif name == "loss":
        for h in range(HEADS):
            reverse = 1 if h in (1, 2) else 0
            heads[h]["config"].reverse = reverse
            heads[h]["tape"] = Tape(frames=70, speed=[12.0, 12.0, 8.0, 10.0][h], reverse=reverse, y=5.0 * h)
        heads[0]["tape"].dropout = (20, 27)
        heads[0]["config"].loss_count = 4
        heads[1]["tape"].dropout = (20, 22)
        heads[1]["config"].loss_count = 0
        heads[2]["tape"].dropout = (20, 23)
        heads[2]["config"].loss_count = 15
        heads[3]["tape"].dropout = (30, 31)
        heads[3]["config"].loss_count = 1
        heads[3]["off"] = [(40000, 42000)]
        heads[2]["restart"] = [70000]
    elif name == "pitch":
        for h in range(HEADS):
            reverse = 1 if h in (1, 3) else 0
            heads[h]["config"].reverse = reverse
        # the register four times too large and four times too small
        heads[0]["tape"] = Tape(frames=60, speed=12.0, reverse=0, y=20.0)
        heads[0]["config"].pitch_init = 4 * 35
        heads[1]["tape"] = Tape(frames=30, speed=3.0, reverse=1, y=-20.0)
        heads[1]["config"].pitch_init = 139 // 4
        # 1 m/s, where the count and the stamps wrap, with D raised twice
        heads[2]["tape"] = Tape(frames=12, speed=1.0, reverse=0, y=33.0, y_step=-0.5)
        heads[2]["config"].pitch_init = 104
        # a speed ramp, a wandering position and a high erasure threshold
        heads[3]["tape"] = Tape(frames=60, speed=6.0, speed_step=0.08, reverse=1, y=-30.0, y_step=1.0)
        heads[3]["config"].lpos_thr = 30
    elif name == "noise":
        for h in range(HEADS):
            reverse = h & 1
            heads[h]["config"] = HeadConfig(reverse=reverse, pitch_init=rng.choice((8, 35, 70, 300)),
                                            loss_count=rng.randint(0, 3), lpos_thr=rng.randint(0, 20))
            speed = rng.uniform(8.0, 12.0)
            heads[h]["tape"] = Tape(frames=70, speed=speed, reverse=reverse, y=rng.uniform(-30, 30),
                                    noise=[0.05, 0.2, 0.5, 1.0][h], clusters=[0.05, 0.1, 0.2, 0.3][h])
    elif name == "edges":
        # Eight samples per um without jitter put A-to-C at 800 samples and
        # T at 1600, so the window edges and 15T/16 fall on whole samples
        # and each edge is met exactly.
        speed = SAMPLE_RATE / 8e6
        for h in range(HEADS):
            reverse = h & 1
            heads[h]["config"].reverse = reverse
            heads[h]["tape"] = Tape(frames=40, speed=speed, reverse=reverse, y=0.0, jitter=0.0, start=1000.0)
            heads[h]["enable"] = 8
        # closes on time at 15T/16, with D (forward) and A (reverse) missing
        heads[0]["tape"].missing = {(10, 3), (20, 3), (21, 3)}
        heads[1]["tape"].missing = {(10, 0), (20, 0), (30, 0)}
        # a four-stripe burst at exactly 5T/8 in place of C, which is position 3
        heads[2]["tape"].missing = {(12, 2), (22, 2)}
        heads[2]["tape"].fakes = [(12, 125.0, 4), (22, 125.0, 4)]
        # a five-stripe burst at exactly -T/16 in place of A, which is not stray
        heads[3]["tape"].reverse = 0
        heads[3]["config"].reverse = 0
        heads[3]["tape"].missing = {(12, 0), (22, 0)}
        heads[3]["tape"].fakes = [(12, -12.5, 5), (22, -12.5, 5)]
    elif name == "random":
        for h in range(HEADS):
            reverse = rng.randint(0, 1)
            speed = rng.uniform(5.0, 12.0)
            frames = int(50 * speed / 12.0) + 10
            heads[h]["config"] = HeadConfig(reverse=reverse, pitch_init=rng.randint(20, 160),
                                            loss_count=rng.randint(0, 6), lpos_thr=rng.randint(0, 63),
                                            sync=rng.getrandbits(8))
            tape = Tape(frames=frames, speed=speed, speed_step=rng.uniform(-0.03, 0.03), reverse=reverse,
                        y=rng.uniform(-35, 35), y_step=rng.uniform(-0.3, 0.3), sync=heads[h]["config"].sync)
            for _ in range(rng.randint(0, 4)):
                tape.missing.add((rng.randrange(5, frames), rng.randrange(4)))
            for _ in range(rng.randint(0, 3)):
                burst = rng.randrange(4)
                tape.extra.add((rng.randrange(5, frames), burst, rng.randint(1, NOMINAL[burst])))
            if rng.random() < 0.5:
                first = rng.randrange(8, frames - 4)
                tape.dropout = (first, first + rng.randint(1, 8))
            heads[h]["tape"] = tape
    else:
        raise SystemExit(f"unknown scenario {name}")
    return heads


def build(name, seed):
    rng = random.Random(seed)
    heads = scenario(name, rng)
    stim = []
    visits = 0
    for h, head in enumerate(heads):
        stripes = head_stimulus(head["tape"], rng, head["enable"])
        head["stripes"] = stripes
        visits = max(visits, stripes[-1][0] + 3000 if stripes else 0)
    # activity per visit
    expect_closes, expect_words, expect_status = [], [], []
    summary = []
    for h, head in enumerate(heads):
        model = FrameHead(head["config"])
        active_changes = {head["enable"]: 1}
        for first, last in head["off"]:
            active_changes[first] = 0
            active_changes[last] = 1
        for visit in head["restart"]:
            active_changes[visit] = 0
            active_changes[visit + 1] = 1
        for visit, value in sorted(active_changes.items()):
            stim.append((visit, h, "A", value))
        # A restart takes the count back to zero, so stripe times are taken
        # from the start of the active stretch, and a stripe from before it is lost.
        stripe_at = {}
        for visit, time in head["stripes"]:
            start = max(v for v, value in active_changes.items() if v <= visit and value == 1)
            if not active_changes_at(active_changes, visit):
                continue
            since = time - (start - head["enable"])
            if since < 0:
                continue
            stripe_at[visit] = int(round(since * 128)) % MOD
        active = 0
        count = 0
        status = (0, 0, 0)
        closes, words = [], []
        for visit in range(visits):
            if visit in active_changes:
                active = active_changes[visit]
                if active:
                    model.enable()
                    count = 0
                else:
                    model.disable()
            closed = False
            if active:
                stripe = stripe_at.get(visit)
                before = len(closes)
                closed = model.visit(visit, count % COUNT_MOD, stripe, closes)
                if closed:
                    model.last_close = closes[before]
                model.lpos(visit, closed, words)
                count += 1
            now = (model.state, model.d, model.p) if model.state != OFF else (0, model.d, 0)
            if now != status:
                expect_status.append((visit, h, now))
                status = now
        for visit, s in sorted(stripe_at.items()):
            stim.append((visit, h, "S", s))
        expect_closes += [(c[0], h, c) for c in closes]
        expect_words += [(w[0], h, w) for w in words]
        good = sum(1 for c in closes if not c[1])
        summary.append((h, len(closes), good, sum(c[3] for c in closes), len(words), [w[2] for w in words]))
    return heads, sorted(stim), visits, expect_closes, expect_words, expect_status, summary


def active_changes_at(changes, visit):
    state = 0
    for when, value in sorted(changes.items()):
        if when > visit:
            break
        state = value
    return state == 1


def write_case(out, name, seed):
    heads, stim, visits, closes, words, status, summary = build(name, seed)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "config.txt", "w") as f:
        # the case length in cycles, four to a visit
        f.write(f"{visits * HEADS:x}\n")
        for head in heads:
            c = head["config"]
            f.write(f"{c.reverse:x} {c.pitch_init:x} {c.loss_count:x} {c.lpos_thr:x} {c.sync:x}\n")
    with open(out / "stim.txt", "w") as f:
        for visit, h, kind, value in stim:
            f.write(f"{visit:x} {h:x} {0 if kind == 'A' else 1:x} {value:x}\n")
    with open(out / "expect.txt", "w") as f:
        for visit, h, c in sorted(closes, key=lambda e: (e[0], e[1])):
            sums = [0 if v is None else v for v in c[4:8]]
            checked = 0 if c[4] is None else 1
            f.write(f"0 {visit:x} {h:x} {c[1]:x} {c[2]:x} {c[3]:x} {checked:x} "
                    + " ".join(f"{v:x}" for v in sums) + f" {c[8]:x} {c[9]:x}\n")
        for visit, h, w in sorted(words, key=lambda e: (e[0], e[1])):
            f.write(f"1 {visit:x} {h:x} {w[1]:x} {w[2]:x} 0 0 0 0 0 0 0 0\n")
        for visit, h, s in sorted(status, key=lambda e: (e[0], e[1])):
            f.write(f"2 {visit:x} {h:x} {s[0]:x} {s[1]:x} {s[2]:x} 0 0 0 0 0 0 0\n")
    with open(out / "summary.txt", "w") as f:
        for h, total, good, losses, nwords, data in summary:
            f.write(f"head {h}: {total} closes, {good} good, {losses} losses, {nwords} words "
                    + " ".join(f"{d:07x}" for d in data) + "\n")
    return heads, summary


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", required=True)
    args = parser.parse_args()
    heads, summary = write_case(Path(args.dir), args.scenario, args.seed)
    for line in summary:
        print(f"head {line[0]}: {line[1]} closes, {line[2]} good, {line[3]} losses, {line[4]} words")
    return heads, summary


if __name__ == "__main__":
    main()
