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
        # F, T and the offset at each placement, and P, I and whether a new
        # burst starts at each stripe, by the visit of the stripe, for the
        # cases that place stripes on an edge
        self.placed = {}
        self.stripe_log = {}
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

    def place(self, visit):
        early, e1, e2, e3, late = self.edges()
        offset = signed(self.first - self.f)
        self.placed[visit - 1] = (self.f, self.t, offset)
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
            self.place(visit)
        ended_in_search = False
        closed = False
        loss = False
        start_lock = self.state == LOCK
        if stripe is not None:
            p = self.p
            interval = (stripe - self.s_last) % MOD
            new_burst = not self.open or interval > p + (p >> 1)
            self.stripe_log[visit] = (p, interval, new_burst)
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
                    found = bits[28:] == sync[::-1] and sum(erasures[28:]) <= 1
                    data_bits = bits[:28][::-1]
                    data_erased = erasures[:28]
                else:
                    found = bits[:8] == sync and sum(erasures[:8]) <= 1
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
    # bursts moved along the tape in um, {(frame, burst): um}, stripe times
    # nudged in samples, {(frame, burst, stripe): samples}, and gaps of um
    # ahead of every frame from an arrival index on, [(index, um)]
    moves: dict = field(default_factory=dict)
    nudges: dict = field(default_factory=dict)
    delays: list = field(default_factory=list)
    # stripes placed on a rule's edge from the model's own F, T and P
    anchors: list = field(default_factory=list)
    # frames written with a quarter of the LPOS shift, whose bit is erased
    weak: set = field(default_factory=set)


def lpos_bits(tape):
    bits = []
    words = tape.lpos_data or [0x5A5A5A5]
    while len(bits) < tape.frames:
        for word in words:
            bits += [(tape.sync >> (7 - i)) & 1 for i in range(8)]
            bits += [(word >> (27 - i)) & 1 for i in range(28)]
    return bits[: tape.frames]


def stripe_events(tape, rng, values=None):
    """(time in samples, frame, burst, stripe, tag) of every stripe, in arrival order.

    values holds the stamp (1/128 sample) of each anchor that the model has
    settled, and the anchor's stripes are moved to it. The first stripe of an
    anchored burst is tagged ("first", index) and an anchored joining stripe
    ("join", index).
    """
    bits = lpos_bits(tape)
    joins = {(a["frame"], a["burst"], a["stripe"]): j for j, a in enumerate(tape.anchors) if a["kind"] == "join"}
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
                    if frame in tape.weak:
                        move /= 4
                    x += move
                x += tape.moves.get((frame, burst), 0.0)
                tag = ("join", joins[(frame, burst, i)]) if (frame, burst, i) in joins else None
                stripes.append((FRAME_UM * frame + x, frame, burst, i, tag))
                if (frame, burst, i) in tape.extra:
                    stripes.append((FRAME_UM * frame + x + 1.6, frame, burst, i, None))
    if tape.dropout:
        stripes = [s for s in stripes if not tape.dropout[0] <= s[1] < tape.dropout[1]]
    # bursts that the format does not have, (frame, start in um, stripes)
    for frame, start, count in tape.fakes:
        for i in range(count):
            stripes.append((FRAME_UM * frame + start + STRIPE_UM * i, frame, -1, 0, None))
    for j, anchor in enumerate(tape.anchors):
        if anchor["kind"] == "burst":
            for i in range(anchor["count"]):
                stripes.append((FRAME_UM * anchor["frame"] + anchor["start"] + STRIPE_UM * i, anchor["frame"], -1, 0,
                                ("burst", j)))
    # spurious stripes alone and in dense clusters, anywhere on the tape
    span = FRAME_UM * tape.frames
    for _ in range(int(tape.noise * tape.frames)):
        x = rng.uniform(0, span)
        stripes.append((x, int(x // FRAME_UM), -1, 0, None))
    for _ in range(int(tape.clusters * tape.frames)):
        x = rng.uniform(0, span)
        for _ in range(rng.randint(2, 9)):
            stripes.append((x, int(x // FRAME_UM), -1, 0, None))
            x += rng.uniform(0.3, 3.0)
    # time along the tape, frame by frame at its own speed
    order = sorted(stripes, key=lambda s: -s[0] if tape.reverse else s[0])
    events = []
    for position, frame, burst, i, tag in order:
        k = tape.frames - 1 - frame if tape.reverse else frame
        run = FRAME_UM * tape.frames - position if tape.reverse else position
        elapsed = 0.0
        for j in range(k):
            elapsed += FRAME_UM * SAMPLE_RATE / ((tape.speed + tape.speed_step * j) * 1e6)
        into = run - FRAME_UM * k + sum(um for first, um in tape.delays if k >= first)
        elapsed += into * SAMPLE_RATE / ((tape.speed + tape.speed_step * k) * 1e6)
        time = tape.start + elapsed + rng.uniform(-tape.jitter, tape.jitter)
        time += tape.nudges.get((frame, burst, i), 0.0)
        events.append((time, frame, burst, i, tag))
    # anchors on their settled stamps, their stripes kept at their spacing
    values = values or {}
    for j, anchor in enumerate(tape.anchors):
        members = [k for k, e in enumerate(events) if e[4] is not None and e[4][1] == j]
        first = min(members, key=lambda k: events[k][0])
        shift = values[j] / 128 - events[first][0] if j in values else 0.0
        for k in members:
            tag = ("first", j) if k == first and anchor["kind"] == "burst" else events[k][4]
            events[k] = (events[k][0] + shift,) + events[k][1:4] + (tag,)
    return sorted(events, key=lambda e: e[0])


def head_stimulus(tape, rng, enable_visit, values=None):
    """Visits (global index) of the stripes of one head, with their times in samples from its enable and tags.

    The first stripe of an anchor with a lag comes that many visits after the
    sample it lies in, which the model needs to see a burst that starts on an
    edge before a close on time.
    """
    stripes = []
    last_visit = -10
    for time, _, _, _, tag in stripe_events(tape, rng, values):
        visit = enable_visit + int(math.floor(time)) + rng.choice((2, 3, 4))
        if tag is not None and tag[0] == "first" and tape.anchors[tag[1]].get("lag"):
            visit = enable_visit + int(math.floor(time)) + tape.anchors[tag[1]]["lag"]
        if visit < last_visit + 2:
            visit = last_visit + 2
        stripes.append((visit, time, tag))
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
    elif name in ("window", "stray", "extra", "burst"):
        # Edges of the frame rules, each met exactly and one step (1/128
        # sample) short, on tapes without jitter at eight samples per um. Stripe
        # 1 of C comes 3/128 sample late in every frame, so T lies 3/128
        # sample off 1600 samples, is no multiple of 8 or 16, and every edge
        # rounds. Each head's anchors follow the F, T and P of the model.
        frames = 30

        def arrival(head, k):
            return frames - 1 - k if heads[head]["config"].reverse else k

        for h in range(HEADS):
            heads[h]["tape"] = Tape(frames=frames, speed=SAMPLE_RATE / 8e6, y=0.0, jitter=0.0, start=1000.0,
                                    nudges={(f, 2, 1): 3 / 128 for f in range(frames)})
            heads[h]["enable"] = 8

        def burst(h, k, where, count, edge, delta, expect, lag=None):
            tape = heads[h]["tape"]
            tape.anchors.append(dict(kind="burst", frame=arrival(h, k), start=where, count=count, edge=edge,
                                     delta=delta, expect=expect, lag=lag))

        def join(h, k, burst_index, stripe, delta, expect, rule="extra"):
            tape = heads[h]["tape"]
            tape.anchors.append(dict(kind="join", frame=arrival(h, k), burst=burst_index, stripe=stripe, delta=delta,
                                     expect=expect, rule=rule))

        for h in (1, 3) if name != "extra" else (1,):
            heads[h]["config"].reverse = 1
            heads[h]["tape"].reverse = 1
        for k in (10, 18):
            if name == "window":
                # T/8 forward: B at the edge, with A and C 10 um early so
                # that A does not run into it and T stays
                burst(0, k, 25.0, 5, "e1", 0 if k == 10 else -1, "good" if k == 10 else "bad")
                heads[0]["tape"].missing.add((k, 1))
                heads[0]["tape"].moves.update({(k, 0): -10.0, (k, 2): -10.0})
                # T/8 in reverse: D, position 0, a step short of the edge and
                # on it, with the next frames later by its lead
                burst(1, k, 125.0, 4, "e1", -1 if k == 10 else 0, "good" if k == 10 else "bad")
                heads[1]["tape"].missing.add((arrival(1, k), 3))
                if k == 10:
                    heads[1]["tape"].delays.append((k + 1, 25.0))
                # 3T/8 forward: B, position 1, with A and C 5 um late
                burst(2, k, 75.0, 5, "e2", -1 if k == 10 else 0, "good" if k == 10 else "bad")
                heads[2]["tape"].missing.add((k, 1))
                heads[2]["tape"].moves.update({(k, 0): 5.0, (k, 2): 5.0})
                # 3T/8 in reverse: B, position 2
                burst(3, k, 70.0, 5, "e2", 0 if k == 10 else -1, "good" if k == 10 else "bad")
                heads[3]["tape"].missing.add((arrival(3, k), 1))
            elif name == "stray":
                # -T/16 forward: A on the edge and a step before it, with C
                # as early so that T stays
                burst(0, k, -12.5, 5, "early", 0 if k == 10 else -1, "good" if k == 10 else "bad")
                heads[0]["tape"].missing.add((k, 0))
                heads[0]["tape"].moves[(k, 2)] = -12.5
                # -T/16 in reverse: D
                burst(1, k, 162.5, 4, "early", 0 if k == 10 else -1, "good" if k == 10 else "bad")
                heads[1]["tape"].missing.add((arrival(1, k), 3))
                # 15T/16 forward: D in place, a step before the edge and on
                # it, in the visit after its sample, so that no close on time
                # comes first; the next frames leave it room. The model's
                # first run takes it 1 um early, inside the open frame.
                burst(2, k, 186.5, 4, "late", -1 if k == 10 else 0, "good" if k == 10 else "bad", lag=1)
                heads[2]["tape"].missing.add((k, 3))
                heads[2]["tape"].delays.append((k + 1, 15.0))
                # 15T/16 in reverse: A, whose good frame moves T, so last
                burst(3, k, -41.5, 5, "late", 0 if k == 10 else -1, "bad" if k == 10 else "good", lag=1)
                heads[3]["tape"].missing.add((arrival(3, k), 0))
                heads[3]["tape"].delays.append((k + 1, 20.0))
            elif name == "extra":
                # a joining stripe at I = P >> 1 and a step below, in LOCK,
                # forward (A5 after A4) and in reverse (B1 after B2)
                join(0, k, 0, 5, 0 if k == 10 else -1, "good" if k == 10 else "bad")
                join(1, k, 1, 1, 0 if k == 10 else -1, "good" if k == 10 else "bad")
            else:
                # the same stripes at I = 1.5 P, which joins, and a step
                # above, which starts a second burst in the position
                join(0, k, 0, 5, 0 if k == 10 else 1, "good" if k == 10 else "bad", "split")
                join(1, k, 1, 1, 0 if k == 10 else 1, "good" if k == 10 else "bad", "split")
                # the last stripe of the position-3 burst 2 P ahead of a
                # visit's count, and a step earlier, which ends the burst and
                # closes the frame a visit sooner
                join(2, k, 3, 4, 0 if k == 10 else -1, "timeout", "timeout")
                join(3, k, 0, 1, 0 if k == 10 else -1, "timeout", "timeout")
        if name == "extra":
            # the same in SEARCH, D4 of the first frame, which the match of
            # A B C D then takes or refuses
            for h, delta in ((2, 0), (3, -1)):
                heads[h]["config"].pitch_init = 40
                join(h, 0, 3, 4, delta, "lock" if delta == 0 else "search")
    elif name == "sync":
        # Words whose sync holds one erased bit (found), two (not found) and
        # the bit of a bad frame, which is 0 and erased (found where the
        # pattern has a 0, not found where it has a 1). An erased data bit
        # flags the word.
        for h in range(HEADS):
            reverse = h & 1
            heads[h]["config"].reverse = reverse
            tape = Tape(frames=150, speed=12.0, reverse=reverse, y=6.0 * h - 9.0,
                        lpos_data=[rng.getrandbits(28) for _ in range(4)])
            tape.weak = {36 + (2 + 3 * h) % 8, 36 + 8 + 5 * h}
            if h < 2:
                tape.weak |= {72 + 1 + h, 72 + 5 + h, 108 + 6 - h}
            else:
                tape.missing = {(72 + 5, h), (108 + 4, h - 2)}
            heads[h]["tape"] = tape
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


def simulate(head, h, visits):
    """The model of one head over the case, from its enable windows and stripes."""
    model = FrameHead(head["config"])
    active_changes = {head["enable"]: 1}
    for first, last in head["off"]:
        active_changes[first] = 0
        active_changes[last] = 1
    for visit in head["restart"]:
        active_changes[visit] = 0
        active_changes[visit + 1] = 1
    # A restart takes the count back to zero, so stripe times are taken
    # from the start of the active stretch, and a stripe from before it is lost.
    stripe_at = {}
    for visit, time, _ in head["stripes"]:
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
    closes, words, changes = [], [], []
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
            changes.append((visit, h, now))
            status = now
    return dict(model=model, active_changes=active_changes, stripe_at=stripe_at, closes=closes, words=words,
                changes=changes)


def edge_value(name, t):
    return {"early": -(t >> 4), "e1": t >> 3, "e2": (3 * t) >> 3, "e3": (5 * t) >> 3, "late": t - (t >> 4)}[name]


def join_target(anchor, previous, stamp, pitch):
    """Stamp of an anchored stripe from the stripe before it and P."""
    delta = anchor["delta"]
    if anchor["rule"] == "extra":
        return previous + (pitch >> 1) + delta
    if anchor["rule"] == "split":
        return previous + pitch + (pitch >> 1) + delta
    # the last stripe of a burst exactly 2 P ahead of a whole sample
    whole = (stamp - delta + 2 * pitch + 127) >> 7
    return (whole << 7) - 2 * pitch + delta


def anchored_stimulus(head, h, rng):
    """Stripes of a head whose anchors sit on the edge that the model's own F, T or P gives.

    Each anchor's stamp is set from a run of the model and the run repeated
    with the same draws until no stamp moves. The case is refused when an
    anchor does not meet its rule as intended, or when the frame or the
    search around it does not end as the scenario expects, because the
    case would then not pin the edge.
    """
    tape = head["tape"]
    if head["off"] or head["restart"]:
        raise SystemExit("anchors need one enable window")
    saved = rng.getstate()
    values = {}
    for _ in range(len(tape.anchors) + 4):
        rng.setstate(saved)
        stripes = head_stimulus(tape, rng, head["enable"], values)
        head["stripes"] = stripes
        run = simulate(head, h, stripes[-1][0] + 3000)
        model = run["model"]
        wanted = {}
        found = {}
        for k, (visit, time, tag) in enumerate(stripes):
            if tag is None or tag[0] not in ("first", "join"):
                continue
            j = tag[1]
            anchor = tape.anchors[j]
            stamp = int(round(time * 128))
            found[j] = visit
            if anchor["kind"] == "burst" and visit in model.placed:
                f, t, _ = model.placed[visit]
                target = (f + edge_value(anchor["edge"], t) + anchor["delta"]) % MOD
                wanted[j] = stamp + signed(target - stamp)
            elif anchor["kind"] == "join" and visit in model.stripe_log:
                wanted[j] = join_target(anchor, int(round(stripes[k - 1][1] * 128)), stamp, model.stripe_log[visit][0])
            else:
                wanted[j] = stamp
        if wanted == values:
            break
        values = wanted
    else:
        raise SystemExit(f"head {h}: the anchors do not settle")
    for j, anchor in enumerate(tape.anchors):
        visit = found.get(j)
        if anchor["kind"] == "burst":
            if visit not in model.placed:
                raise SystemExit(f"head {h}: anchor {j} is not placed in LOCK")
            f, t, offset = model.placed[visit]
            if offset != edge_value(anchor["edge"], t) + anchor["delta"]:
                raise SystemExit(f"head {h}: anchor {j} is placed at {offset}")
        else:
            if visit not in model.stripe_log:
                raise SystemExit(f"head {h}: anchor {j} is not seen")
            pitch, interval, new_burst = model.stripe_log[visit]
            rule, delta = anchor["rule"], anchor["delta"]
            if rule == "extra" and (new_burst or interval != (pitch >> 1) + delta):
                raise SystemExit(f"head {h}: anchor {j} joins at {interval}")
            if rule == "split" and (new_burst != (delta > 0) or interval != pitch + (pitch >> 1) + delta):
                raise SystemExit(f"head {h}: anchor {j} comes at {interval}")
            if rule == "timeout" and new_burst:
                raise SystemExit(f"head {h}: anchor {j} does not join a burst")
        outcome = anchor["expect"]
        if outcome == "timeout":
            # the first visit whose (n << 7) - s_last exceeds 2 P ends the burst
            # in position 3, and so the frame
            stamp = values[j]
            count = (stamp + 2 * pitch) // 128 + 1
            after = [c for c in run["closes"] if c[0] > visit]
            if not after or after[0][0] - head["enable"] != count:
                raise SystemExit(f"head {h}: the frame of anchor {j} does not close at count {count}")
        elif outcome in ("good", "bad"):
            after = [c for c in run["closes"] if c[0] > visit]
            if not after or after[0][1] != (outcome == "bad"):
                raise SystemExit(f"head {h}: the frame of anchor {j} is not {outcome}")
        else:
            locked = any(visit < c[0] <= visit + 800 and c[2][0] == LOCK for c in run["changes"])
            if locked != (outcome == "lock"):
                raise SystemExit(f"head {h}: the search of anchor {j} does not end in {outcome}")
    return stripes


def build(name, seed):
    rng = random.Random(seed)
    heads = scenario(name, rng)
    stim = []
    visits = 0
    for h, head in enumerate(heads):
        if head["tape"].anchors:
            stripes = anchored_stimulus(head, h, rng)
        else:
            stripes = head_stimulus(head["tape"], rng, head["enable"])
        head["stripes"] = stripes
        visits = max(visits, stripes[-1][0] + 3000 if stripes else 0)
    # activity per visit
    expect_closes, expect_words, expect_status = [], [], []
    summary = []
    for h, head in enumerate(heads):
        run = simulate(head, h, visits)
        for visit, value in sorted(run["active_changes"].items()):
            stim.append((visit, h, "A", value))
        for visit, s in sorted(run["stripe_at"].items()):
            stim.append((visit, h, "S", s))
        closes, words = run["closes"], run["words"]
        expect_closes += [(c[0], h, c) for c in closes]
        expect_words += [(w[0], h, w) for w in words]
        expect_status += run["changes"]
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
