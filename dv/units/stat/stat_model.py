"""Statistics engine model, written from doc/units/stat.rst.

The moments, counts, target LMS, commits, pending registers and solver turns
are exact. Solves are done in floating point and in the chapter's integer
arithmetic from the model's own moments, and a refresh is exact arithmetic on
the values the store holds.
"""

import math
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

# the register limits on K and TGT_MU are the reference model's
from rftmodel.stat import K_MAX, K_MIN, MU_MIN, MU_OVER_K  # noqa: E402

NUM_CTX = 16
FRAME = 4
MEAN_W, MEAN_F = 20, 12
SQ_W, SQ_F = 25, 10
FIELD_W = [MEAN_W] * 3 + [SQ_W] * 6
FIELD_F = [MEAN_F] * 3 + [SQ_F] * 6
# the solver's view of a context: both kinds of field in 1/256
JOB_F = 8
JOB_W = [MEAN_W - MEAN_F + JOB_F] * 3 + [SQ_W - SQ_F + JOB_F] * 6
COUNT_MAX = 1023
ACC_F = 16
ACC_MAX = (1 << 23) - 1
ACC_MIN = -(1 << 23)
SOLVE_LATENCY = 24
TURN_FRAMES = 7
REFRESH_READS = (4, 16)
REFRESH_LATENCY = 8
# a solve reads the pending register until this phase, and the track's pending writes wait
PENDING_LOCK = 7
UPDATE_WRITE = 5
FLAG_FREEZE = 1

# word bits in stim.txt
W_VALID, W_BIT, W_FREEZE, W_TRAIN, W_TRAIN_BIT, W_HOLD = 0, 3, 4, 5, 6, 7


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def clip(value, low, high):
    return max(low, min(high, value))


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def pm(bit):
    return 1 if bit else -1


def pack_moments(fields):
    word, lsb = 0, 0
    for value, width in zip(fields, FIELD_W):
        word |= (value & ((1 << width) - 1)) << lsb
        lsb += width
    return word


def job_fields(fields):
    """A context as the solver takes it: every field floored to 1/256."""
    return [value >> (frac - JOB_F) for value, frac in zip(fields, FIELD_F)]


def job_moments(fields):
    """Pending-register word of a context."""
    word, lsb = 0, 0
    for value, width in zip(job_fields(fields), JOB_W):
        word |= (value & ((1 << width) - 1)) << lsb
        lsb += width
    return word


def unpack_moments(word):
    fields, lsb = [], 0
    for width in FIELD_W:
        fields.append(signed(word >> lsb, width))
        lsb += width
    return fields


@dataclass
class Config:
    """Register images of one track."""

    ctrl: int
    target: int
    stat: int
    det_cfg: int

    @property
    def enable(self):
        return bool(self.ctrl & 1)

    @property
    def hold(self):
        return bool(self.ctrl >> 2 & 1)

    @property
    def ctx_en(self):
        return bool(self.stat & 1)

    @property
    def tgt_en(self):
        return bool(self.stat >> 1 & 1)

    @property
    def k(self):
        return clip(self.stat >> 4 & 15, K_MIN, K_MAX)

    @property
    def mu(self):
        return max(MU_MIN, self.k + MU_OVER_K, self.stat >> 8 & 15)

    @property
    def min_count(self):
        return self.stat >> 12 & 63

    def reg_tap(self, index):
        return signed(self.target >> (8 * index), 8)


@dataclass
class TrackState:
    bits: list = field(default_factory=lambda: [0, 0, 0])
    freeze: list = field(default_factory=lambda: [0, 0])
    fill: int = 0
    cleared: int = None
    res: list = field(default_factory=lambda: [0, 0])
    bitcnt: int = 0
    acc: list = field(default_factory=lambda: [0, 0])
    tgt: list = field(default_factory=lambda: [0, 0])
    delta: list = field(default_factory=lambda: [0, 0])
    refresh: int = 0
    counts: list = field(default_factory=lambda: [0] * NUM_CTX)
    moments: list = field(default_factory=lambda: [[0] * 9 for _ in range(NUM_CTX)])
    pending: tuple = None
    # store as the detector holds it: ctx -> [p1, p2, add, weight, tb0, tb1]
    store: list = field(default_factory=lambda: [[0] * 6 for _ in range(NUM_CTX)])


def shift_right(value, shift):
    return value >> shift if shift >= 0 else value << -shift


def round_shift(value, shift):
    return rnd(value, shift) if shift > 0 else value << -shift


def recip_table(index):
    return round(2**15 / (128 + index + 0.5))


def reciprocal(det):
    """R of the chapter, about 2^14 * 2^e / D, from the table and one Newton step."""
    exponent = det.bit_length()
    first = recip_table((det >> (exponent - 8)) & 127)
    product = ((det >> (exponent - 15)) * first) >> 8
    return (first * ((1 << 15) - product)) >> 7


LN_EXP = [round(128 * math.log(2) * x) for x in range(25)]
LN_FRAC = [round(128 * math.log(1 + (w + 0.5) / 32)) for w in range(32)]
WEIGHT_MANT = [min(15, round(16 / (1 + (w + 0.5) / 32))) for w in range(32)]
KEYS = ["00", "01", "02", "11", "12", "22"]


def variance_terms(var):
    """ADD and the weight code {S, M} of a variance V in 1/256."""
    exponent = var.bit_length() - 1
    frac = shift_right(var, exponent - 5) & 31
    add = 0 if exponent < 4 else min(255, (LN_EXP[exponent - 4] + LN_FRAC[frac] + 4) >> 3)
    if exponent < 8:
        return add, 15
    return add, min(15, exponent - 8) << 4 | WEIGHT_MANT[frac]


def int_solve(fields, target, ctx):
    """The chapter's integer solve of one context from the solver's view of its
    moments: the six store values, or the reason it is singular."""
    means = fields[:3]
    second = dict(zip(KEYS, fields[3:]))
    cov = {key: 16 * value - rnd(means[int(key[0])] * means[int(key[1])], 4) for key, value in second.items()}
    for key in ("00", "11", "22"):
        cov[key] = max(cov[key], 0)
    scale = [(cov[f"{i}{i}"].bit_length() - 14) >> 1 for i in range(3)]
    c = {key: clip(round_shift(value, scale[int(key[0])] + scale[int(key[1])]), -32767, 32767)
         for key, value in cov.items()}
    det = c["11"] * c["22"] - c["12"] * c["12"]
    if det <= (c["11"] * c["22"]) >> 6:
        return {"singular": True, "why": "correlation"}
    exponent = det.bit_length()
    recip = reciprocal(det)
    numerators = (c["22"] * c["01"] - c["12"] * c["02"], c["11"] * c["02"] - c["12"] * c["01"])
    taps, scaled, shifts = [], [], []
    for index, numerator in enumerate(numerators):
        for shift in range(5):
            value = numerator >> (exponent - 14 + shift)
            if -32767 <= value <= 32767:
                break
        else:
            return {"singular": True, "why": "numerator"}
        delta = scale[0] - scale[index + 1]
        taps.append(rnd(value * recip, 22 - delta - shift))
        scaled.append(rnd(value * recip, 16))
        shifts.append(shift)
    if any(tap < -128 or tap > 127 for tap in taps):
        return {"singular": True, "why": "tap"}
    dot = (scaled[0] * c["01"] << shifts[0]) + (scaled[1] * c["02"] << shifts[1])
    var = max(1, shift_right(c["00"] - rnd(dot, 12), 4 - 2 * scale[0]))
    add, weight = variance_terms(var)

    t0, t1, t2 = target
    a = [pm(ctx >> 3 & 1), pm(ctx >> 2 & 1), pm(ctx >> 1 & 1), pm(ctx & 1)]
    s_k = a[0] * t0 + a[1] * t1 + a[2] * t2
    s_k1 = a[1] * t0 + a[2] * t1 + a[3] * t2
    u = a[2] * t0 + a[3] * t1
    m = [rnd(value, 2) for value in means]
    x1 = 64 * s_k1 + m[1]
    x2 = 64 * u + m[2]
    x3 = 64 * t2
    base = 64 * (64 * s_k + m[0])
    z = base - taps[0] * x1 - taps[1] * x2
    tb = [clip(rnd(z + taps[1] * x3, 12), -512, 511), clip(rnd(z - taps[1] * x3, 12), -512, 511)]
    return {"singular": False, "values": [taps[0], taps[1], add, weight, tb[0], tb[1]], "shifts": shifts}


def float_solve(fields, target, ctx):
    """Real-valued solve of one context from the solver's view of its moments."""
    mean = [value / 2**JOB_F for value in fields[:3]]
    sq = {key: value / 2**JOB_F for key, value in zip(["00", "01", "02", "11", "12", "22"], fields[3:])}
    cov = {key: sq[key] - mean[int(key[0])] * mean[int(key[1])] for key in sq}
    for key in ("00", "11", "22"):
        cov[key] = max(cov[key], 0.0)
    c11, c22, c12 = cov["11"], cov["22"], cov["12"]
    det = c11 * c22 - c12 * c12
    product = c11 * c22
    rho2 = (c12 * c12 / product) if product > 0 else 1.0
    singular = det <= product / 64
    if singular:
        return {"singular": True, "rho2": rho2, "margin": 0.0}
    p1 = (c22 * cov["01"] - c12 * cov["02"]) / det
    p2 = (c11 * cov["02"] - c12 * cov["01"]) / det
    # the integer solve's numerator guard is exact, so it has no border
    if int_solve(fields, target, ctx).get("why") == "numerator":
        return {"singular": True, "rho2": rho2, "margin": math.inf, "clipped": True, "P1": 64 * p1, "P2": 64 * p2}
    # taps outside the 8-bit range count as a near-singular system
    margin = min(min(64 * tap + 128.5, 127.5 - 64 * tap) for tap in (p1, p2))
    if margin < 0:
        return {"singular": True, "rho2": rho2, "margin": margin}
    var = cov["00"] - p1 * cov["01"] - p2 * cov["02"]
    var = max(var, 1 / 16)
    mu = mean[0] - p1 * mean[1] - p2 * mean[2]
    t0, t1, t2 = target
    a = [pm(ctx >> 3 & 1), pm(ctx >> 2 & 1), pm(ctx >> 1 & 1), pm(ctx & 1)]
    s_k = a[0] * t0 + a[1] * t1 + a[2] * t2
    s_k1 = a[1] * t0 + a[2] * t1 + a[3] * t2
    tb = []
    for a4 in (-1, 1):
        s_k2 = a[2] * t0 + a[3] * t1 + a4 * t2
        tb.append(s_k - p1 * s_k1 - p2 * s_k2 + mu)
    return {
        "singular": False,
        "rho2": rho2,
        "margin": margin,
        "P1": 64 * p1,
        "P2": 64 * p2,
        "ADD": 16 * math.log(16 * var),
        "gain": cov["00"] / var,
        "weight": 16 / var,
        "TB": tb,
    }


def euclid_add(weight):
    """ADD_E of a Euclidean weight M*2^-S, 16 ln(16 sigma^2) with sigma^2 = 16 2^S / M."""
    mant, shift = weight & 15, weight >> 4
    if mant == 0:
        return 0
    lne = round(128 * math.log(2) * (8 + shift))
    lnm = round(128 * math.log(mant))
    return min(255, max(0, (lne - lnm + 4) // 8))


def refresh_values(stored, ctx, delta):
    """Exact refresh of one context's branch constants after a target commit."""
    p1, p2, add, weight, tb0, tb1 = stored
    d1, d2 = delta
    a = [pm(ctx >> 3 & 1), pm(ctx >> 2 & 1), pm(ctx >> 1 & 1), pm(ctx & 1)]
    x1 = 64 * (a[2] * d1 + a[3] * d2)
    x2 = 64 * a[3] * d1
    x3 = 64 * d2
    ds_k = a[1] * d1 + a[2] * d2
    z = -p1 * x1 - p2 * x2
    new0 = clip(rnd(4096 * (tb0 + ds_k) + z + p2 * x3, 12), -512, 511)
    new1 = clip(rnd(4096 * (tb1 + ds_k) + z - p2 * x3, 12), -512, 511)
    return [p1, p2, add, weight, new0, new1]


class Engine:
    """Cycle schedule of one lane's engine."""

    def __init__(self, configs, stim, resets, tracks, commits=()):
        """commits: register commits as (request cycle, track, ctx, [p1, p2, add, weight, tb0, tb1])."""
        self.commit_requests = {}
        for cycle, trk, ctx, values in commits:
            self.commit_requests.setdefault(cycle, []).append({"cycle": cycle, "track": trk, "ctx": ctx,
                                                               "values": list(values)})
        self.cfg = configs
        self.stim = stim
        self.resets = resets
        self.tracks = tracks
        self.state = [TrackState() for _ in range(tracks)]
        for trk, cfg in enumerate(configs):
            st = self.state[trk]
            st.tgt = [cfg.reg_tap(1), cfg.reg_tap(2)]
            st.acc = [st.tgt[0] << ACC_F, st.tgt[1] << ACC_F]
        self.writes = []
        self.jobs = []
        self.results = []
        self.targets = []
        self.effects = {}
        # cycles of the words that armed a track, and of the words that adapted
        self.arms = []
        self.adapting = []

    def later(self, cycle, order, action):
        self.effects.setdefault(cycle, []).append((order, action))

    def target_of(self, trk):
        cfg, st = self.cfg[trk], self.state[trk]
        if cfg.tgt_en:
            return (cfg.reg_tap(0), st.tgt[0], st.tgt[1])
        return (cfg.reg_tap(0), cfg.reg_tap(1), cfg.reg_tap(2))

    def reset_within(self, trk, first, last):
        return any(self.resets[c] >> trk & 1 for c in range(max(first, 0), min(last, len(self.resets) - 1) + 1))

    def word(self, cycle, data):
        trk = data >> 1 & 3
        if trk >= self.tracks:
            return
        cfg, st = self.cfg[trk], self.state[trk]
        if not cfg.enable:
            return
        train = data >> W_TRAIN & 1
        bit = (data >> W_TRAIN_BIT & 1) if train else (data >> W_BIT & 1)
        freeze = data >> W_FREEZE & 1
        hold = data >> W_HOLD & 1
        y = signed(data >> 8, 8)
        t0, t1, t2 = self.target_of(trk)
        a1, a2, a3 = st.bits
        s_k = pm(bit) * t0 + pm(a1) * t1 + pm(a2) * t2
        r = clip(y - s_k, -127, 127)
        ctx = bit << 3 | a1 << 2 | a2 << 1 | a3
        r1, r2 = st.res
        if st.cleared is not None and st.cleared < cycle:
            st.fill = 0
            st.cleared = None
        adapt = st.fill == 4 and not (freeze or st.freeze[0] or st.freeze[1]) and not cfg.hold and not hold
        wrap = cfg.tgt_en and st.bitcnt == 255

        st.bits = [bit, a1, a2]
        st.freeze = [freeze, st.freeze[0]]
        # fill count: armed by a training word that is not held, and cleared
        # by a context reset, which wins over the advance of its own cycle
        if st.cleared == cycle:
            st.fill = 0
            st.cleared = None
        elif st.fill or (train and not hold):
            if not st.fill:
                self.arms.append((cycle, trk))
            st.fill = min(st.fill + 1, 4)
        if adapt:
            self.adapting.append((cycle, trk))
        st.res = [r, r1]
        if cfg.tgt_en:
            st.bitcnt = (st.bitcnt + 1) & 255

        if adapt and cfg.tgt_en:
            step = r << (ACC_F - cfg.mu)
            st.acc[0] = clip(st.acc[0] + pm(a1) * step, ACC_MIN, ACC_MAX)
            st.acc[1] = clip(st.acc[1] + pm(a2) * step, ACC_MIN, ACC_MAX)
        if wrap:
            new = [clip(rnd(value, ACC_F), -128, 127) for value in st.acc]
            if new != st.tgt:
                delta = [new[0] - st.tgt[0], new[1] - st.tgt[1]]
                self.later(cycle + 4, 1, ("commit", trk, new, delta))

        if adapt and cfg.ctx_en and not self.reset_within(trk, cycle, cycle + UPDATE_WRITE):
            samples = [r, r1, r2, r * r, r * r1, r * r2, r1 * r1, r1 * r2, r2 * r2]
            n = st.counts[ctx]
            shift = min(cfg.k, n.bit_length())
            half = (1 << (shift - 1)) if shift else 0
            fields = st.moments[ctx]
            new_fields = []
            for value, sample, frac in zip(fields, samples, FIELD_F):
                if shift == 0:
                    new_fields.append(sample << frac)
                else:
                    new_fields.append(value + ((sample << frac) - value + half >> shift))
            st.moments[ctx] = new_fields
            st.counts[ctx] = min(n + 1, COUNT_MAX)
            self.writes.append((cycle + UPDATE_WRITE, trk, ctx, st.counts[ctx], pack_moments(new_fields)))
            if st.counts[ctx] >= cfg.min_count:
                self.later(cycle + UPDATE_WRITE + 1, 1, ("pending", trk, ctx, list(new_fields)))

    def apply(self, cycle):
        for _, action in sorted(self.effects.pop(cycle, []), key=lambda item: item[0]):
            kind, trk = action[0], action[1]
            st = self.state[trk]
            if kind == "commit":
                st.tgt = action[2]
                st.delta = action[3]
                self.targets.append((cycle, trk, action[2]))
                if self.cfg[trk].ctx_en:
                    st.refresh = 16
            elif kind == "refresh_step":
                st.refresh = action[2]
            elif kind == "pending_clear":
                st.pending = None
            elif kind == "pending":
                # the write happened in the previous cycle
                start = self.solve_start.get(trk)
                if start is None or not start <= cycle - 1 <= start + PENDING_LOCK:
                    st.pending = (action[2], action[3])
            elif kind == "store":
                st.store[action[2]] = action[3]
            elif kind == "euclid":
                cfg = self.cfg[trk]
                t0, t1, t2 = self.target_of(trk)
                weight = (cfg.det_cfg >> 8 & 15) << 4 | (cfg.det_cfg >> 4 & 15)
                for ctx in range(NUM_CTX):
                    a = [pm(ctx >> 3 & 1), pm(ctx >> 2 & 1), pm(ctx >> 1 & 1)]
                    tb = a[0] * t0 + a[1] * t1 + a[2] * t2
                    st.store[ctx] = [0, 0, euclid_add(weight), weight, tb, tb]

    def launch(self, cycle):
        # refresh reads of a running refresh turn
        for turn_job in list(self.refresh_turns):
            age = cycle - turn_job["start"]
            if age in REFRESH_READS:
                self.refresh_read(cycle, turn_job)
        self.refresh_turns = [job for job in self.refresh_turns if cycle - job["start"] < REFRESH_READS[-1]]

        eq = cycle % FRAME
        frame = cycle // FRAME
        turn = (frame // TURN_FRAMES) % FRAME
        if eq != turn or frame % TURN_FRAMES or turn >= self.tracks:
            return
        cfg, st = self.cfg[turn], self.state[turn]
        if not cfg.ctx_en or self.resets[cycle] >> turn & 1:
            return
        if st.refresh:
            self.refresh_turns.append({"start": cycle, "track": turn})
        elif st.pending is not None:
            ctx, fields = st.pending
            self.solve_start[turn] = cycle
            self.jobs.append((cycle, turn, 0, ctx, job_moments(fields)))
            self.later(cycle + 1, 0, ("pending_clear", turn))
            job = {"start": cycle, "end": cycle + SOLVE_LATENCY, "track": turn, "kind": "solve", "ctx": ctx,
                   "fields": job_fields(fields), "target": self.target_of(turn)}
            if not self.reset_within(turn, cycle, cycle + SOLVE_LATENCY):
                self.inflight.append(job)

    def refresh_read(self, cycle, turn_job):
        """One context of a refresh turn: taps read now, the rest at the write."""
        trk = turn_job["track"]
        st = self.state[trk]
        if not st.refresh or self.reset_within(trk, turn_job["start"], cycle):
            return
        ctx = 16 - st.refresh
        self.jobs.append((cycle, trk, 1, ctx, None))
        st.refresh -= 1
        job = {"start": cycle, "end": cycle + REFRESH_LATENCY, "track": trk, "kind": "refresh", "ctx": ctx,
               "delta": list(st.delta), "taps": list(st.store[ctx][:2])}
        if not self.reset_within(trk, turn_job["start"], cycle + REFRESH_LATENCY):
            self.inflight.append(job)

    def milestones(self, cycle):
        for job in self.inflight:
            if job["end"] == cycle:
                self.finish(cycle, job)
        self.inflight = [job for job in self.inflight if job["end"] > cycle]

    def finish(self, cycle, job):
        trk, ctx = job["track"], job["ctx"]
        st = self.state[trk]
        if job["kind"] == "refresh":
            stored = list(st.store[ctx])
            if stored[:2] != job["taps"]:
                # a register commit changed the taps since the read, and it stays
                values, kept = stored, True
            else:
                values, kept = refresh_values(stored, ctx, job["delta"]), False
            self.results.append({"cycle": cycle, "track": trk, "ctx": ctx, "kind": "refresh", "values": values,
                                 "kept": kept})
            self.engine_writes.add((cycle, trk))
            self.later(cycle + 1, 2, ("store", trk, ctx, values))
        else:
            solved = float_solve(job["fields"], job["target"], ctx)
            exact = int_solve(job["fields"], job["target"], ctx)
            self.results.append({"cycle": cycle, "track": trk, "ctx": ctx, "kind": "solve", "solve": solved,
                                 "exact": exact})
            written = self.rtl_writes.get((cycle, trk))
            if written is not None:
                self.engine_writes.add((cycle, trk))
                if not solved["singular"]:
                    self.later(cycle + 1, 2, ("store", trk, ctx, written))

    def register_commits(self, cycle):
        """Register commits wait for the track's slot, behind an engine write there."""
        waiting = []
        for commit in self.commits_waiting:
            trk = commit["track"]
            if cycle > commit["cycle"] and cycle % FRAME == trk and (cycle, trk) not in self.engine_writes:
                self.later(cycle + 1, 3, ("store", trk, commit["ctx"], commit["values"]))
                self.commit_points.append((cycle, trk, commit["ctx"]))
            else:
                waiting.append(commit)
        self.commits_waiting = waiting

    def run(self, cycles, rtl_writes=None):
        """rtl_writes maps (cycle, track) of a solve to the six values the
        store received, which later refreshes start from."""
        self.rtl_writes = rtl_writes or {}
        self.inflight = []
        self.refresh_turns = []
        self.solve_start = {}
        self.engine_writes = set()
        self.commits_waiting = []
        self.commit_points = []
        for cycle in range(cycles):
            self.apply(cycle)
            self.milestones(cycle)
            self.register_commits(cycle)
            for trk in range(self.tracks):
                if cycle < len(self.resets) and self.resets[cycle] >> trk & 1:
                    self.state[trk].counts = [0] * NUM_CTX
                    self.state[trk].cleared = cycle
                    self.later(cycle + 1, 9, ("pending_clear", trk))
                    self.later(cycle + 1, 9, ("refresh_step", trk, 0))
                    hit = cycle + 1 + (trk - (cycle + 1)) % FRAME
                    self.later(hit + 1, 9, ("euclid", trk))
            self.launch(cycle)
            if self.stim[cycle] & 1:
                self.word(cycle, self.stim[cycle])
            self.commits_waiting += self.commit_requests.get(cycle, [])
        return self
