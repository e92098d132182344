#!/usr/bin/env python3
"""Floating-point model of the statistics engine, and the comparison of a
top-level test's parameter store with it.

The model keeps the engine's 16 contexts per track with real moments and with
the chapter's integer moment fields, the same forgetting rule, the same
adapting words, target LMS and commit points, and solves a context at the
engine's solve points. A top-level test compares the store with a real solve
of the moments as the pending register holds them, floored to 1/256.
"""

import argparse
import heapq
import math
import os
import re
import sys

import numpy as np

if __name__ == "__main__":
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from rftmodel import dumps, regmap  # noqa: E402
from rftmodel.bmu import add_euclid  # noqa: E402
from rftmodel.fixed import field, sfield  # noqa: E402

NUM_CONTEXTS = 16
COUNT_MAX = 1023
RESIDUAL_MAX = 127
TARGET_PERIOD = 256
ACC_MAX = 128.0 - 2.0 ** -16
K_MIN, K_MAX = 4, 10
MU_MIN = 12
MU_OVER_K = 4
FLAG_FREEZE = 1
FILL_FULL = 4

# engine timing, in cycles from a word at the engine input or a job start
PENDING_DELAY = 5
COMMIT_DELAY = 4
JOB_WRITE = 24
JOB_TARGET = 0
FRAME = 4
TURN_FRAMES = 7
ROUND = 4 * TURN_FRAMES * FRAME
# a refresh turn reads its first context in phase 4 and writes it in phase
# 12, and its second in phases 16 and 24
REFRESH_PER_TURN = 2
REFRESH_READ = 4
REFRESH_SPACING = 12
REFRESH_WRITE = 8
# a solve holds the pending register in phases 0 to 7
PENDING_LOCK = 7

# singular threshold D <= c11*c22/64, and the band in which a solve may go
# either way
SINGULAR_RHO2 = 63.0 / 64.0
BORDER_RHO = (0.97, 0.995)
TAP_LIMITS = (-2.0, 127.0 / 64.0)
TAP_BORDER = 3.0 / 64.0

# store tolerances of the statistics chapter
TOL_TAP = 2.0
TOL_TB = 2.0
TOL_ADD = 1.0
TOL_WEIGHT = 1.0 / 8.0
WEIGHT_MAX = 15.0
SMALL_VARIANCE = 0.25
SMALL_VARIANCE_ADD = 2.0

# integer solve
COV_LIMIT = 32767
NUMERATOR_SHIFTS = 5


def bitlen(value):
    return int(value).bit_length()


def forgetting_shift(count, k):
    """Shift j of an update of a context whose count before it is count."""
    return min(k, bitlen(count))


# the chapter's moment fields: sample lags (i, j) and fractional bits, with
# j = None for a mean
FIELDS = ((0, None, 12), (1, None, 12), (2, None, 12),
          (0, 0, 10), (0, 1, 10), (0, 2, 10), (1, 1, 10), (1, 2, 10), (2, 2, 10))


def fixed_update(word, vector, shift):
    """Bit-exact update of a context's nine moment fields."""
    half = (1 << (shift - 1)) if shift > 0 else 0
    out = word.copy()
    for index, (i, j, fraction) in enumerate(FIELDS):
        sample = (int(vector[i]) if j is None else int(vector[i]) * int(vector[j])) << fraction
        out[index] = int(word[index]) + ((sample - int(word[index]) + half) >> shift)
    return out


# the pending register and the solver keep each field floored to 1/256
PENDING_FRACTION = 8


def pending_value(value, fraction):
    return (int(value) >> (fraction - PENDING_FRACTION)) / 2.0 ** PENDING_FRACTION


def fixed_to_real(word):
    mean = np.array([pending_value(word[index], FIELDS[index][2]) for index in range(3)])
    second = np.zeros((3, 3))
    for index, (i, j, fraction) in enumerate(FIELDS[3:], start=3):
        second[i, j] = second[j, i] = pending_value(word[index], fraction)
    return mean, second


def stat_config(value):
    k = min(K_MAX, max(K_MIN, field(value, 4, 4)))
    return {
        "ctx_en": bool(value & 1),
        "tgt_en": bool(value & 2),
        "k": k,
        "mu": max(MU_MIN, k + MU_OVER_K, field(value, 8, 4)),
        "min_count": field(value, 12, 6),
    }


def target_of(value):
    return tuple(sfield(value, 8 * index, 8) for index in range(3))


def branch_bits(branch):
    """Bits (a_k, .., a_k-4) of a branch as +1 and -1."""
    return [1 if (branch >> (4 - index)) & 1 else -1 for index in range(5)]


def ideal_triplet(branch, target):
    a = branch_bits(branch)
    t0, t1, t2 = target
    return [t0 * a[lag] + t1 * a[lag + 1] + t2 * a[lag + 2] for lag in range(3)]


def clip(value, low, high):
    return min(high, max(low, value))


def euclid_entry(det_cfg, target, context):
    """Euclidean-equivalent store entry of a context after a context reset:
    register values, with ADD_E on the scale of the solved contexts."""
    mantissa, shift = field(det_cfg, 4, 4), field(det_cfg, 8, 4)
    tb = [ideal_triplet(2 * context + d, target)[0] for d in range(2)]
    return {"kind": "exact", "p1": 0, "p2": 0, "add": add_euclid(mantissa, shift),
            "weight": (shift << 4) | mantissa,
            "tb": [clip(value, -512, 511) for value in tb]}


def zero_entry():
    return {"kind": "exact", "p1": 0, "p2": 0, "add": 0, "weight": 0, "tb": [0, 0]}


def rnd(value, shift):
    """floor((value + 2^(shift-1)) / 2^shift), a left shift for shift <= 0."""
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def shift_down(value, shift):
    return value >> shift if shift >= 0 else value << -shift


RECIP = [round(2 ** 15 / (d + 0.5)) for d in range(128, 256)]
LNE = [round(128 * math.log(2) * x) for x in range(32)]
LNF = [round(128 * math.log(1 + (w + 0.5) / 32)) for w in range(32)]
MANTISSA = [min(15, round(16 / (1 + (w + 0.5) / 32))) for w in range(32)]


def variance_codes(variance):
    """ADD and the weight code (S << 4 | M) of a variance V in 1/256."""
    exponent = variance.bit_length() - 1
    w = shift_down(variance, exponent - 5) & 31
    add = 0 if exponent < 4 else min(255, (LNE[exponent - 4] + LNF[w] + 4) // 8)
    if exponent < 8:
        return add, 15
    return add, (min(15, exponent - 8) << 4) | MANTISSA[w]


def integer_solve(fields, target, context):
    """The chapter's integer solve of one context.

    fields are the pending moments M0, M1, M2, S00, S01, S02, S11, S12 and
    S22 in 1/256. Returns {"singular": None or "correlation", "numerator" or
    "tap", "values": (P1, P2, ADD, WEIGHT, TB0, TB1), "shifts": (s1, s2)}.
    """
    means = [int(value) for value in fields[:3]]
    second = {(i, j): int(value) for (i, j, _), value in zip(FIELDS[3:], fields[3:])}
    cov = {}
    for (i, j), value in second.items():
        cov[(i, j)] = 16 * value - rnd(means[i] * means[j], 4)
    for i in range(3):
        cov[(i, i)] = max(cov[(i, i)], 0)
    scale = [(cov[(i, i)].bit_length() - 14) >> 1 for i in range(3)]
    c = {key: clip(rnd(value, scale[key[0]] + scale[key[1]]), -COV_LIMIT, COV_LIMIT)
         for key, value in cov.items()}
    c11, c22, c12, c01, c02 = c[(1, 1)], c[(2, 2)], c[(1, 2)], c[(0, 1)], c[(0, 2)]

    det = c11 * c22 - c12 * c12
    if det <= (c11 * c22) >> 6:
        return {"singular": "correlation"}
    numerators = (c22 * c01 - c12 * c02, c11 * c02 - c12 * c01)
    e = det.bit_length()
    first = RECIP[(det >> (e - 8)) - 128]
    half = ((det >> (e - 15)) * first) >> 8
    recip = (first * ((1 << 15) - half)) >> 7

    taps, scaled, shifts = [], [], []
    for index, numerator in enumerate(numerators):
        fits = [shift for shift in range(NUMERATOR_SHIFTS)
                if -COV_LIMIT <= numerator >> (e - 14 + shift) <= COV_LIMIT]
        if not fits:
            return {"singular": "numerator"}
        shift = fits[0]
        reduced = numerator >> (e - 14 + shift)
        delta = scale[0] - scale[index + 1]
        taps.append(rnd(reduced * recip, 22 - delta - shift))
        scaled.append(rnd(reduced * recip, 16))
        shifts.append(shift)
    if any(not -128 <= tap <= 127 for tap in taps):
        return {"singular": "tap", "shifts": tuple(shifts)}

    v = c[(0, 0)] - rnd((scaled[0] * c01 << shifts[0]) + (scaled[1] * c02 << shifts[1]), 12)
    variance = max(1, shift_down(v, 4 - 2 * scale[0]))
    add, weight = variance_codes(variance)

    t0, t1, t2 = target
    a = [1 if context >> bit & 1 else -1 for bit in (3, 2, 1, 0)]
    s_k = a[0] * t0 + a[1] * t1 + a[2] * t2
    s_k1 = a[1] * t0 + a[2] * t1 + a[3] * t2
    u = a[2] * t0 + a[3] * t1
    m = [rnd(value, 2) for value in means]
    x1 = 64 * s_k1 + m[1]
    x2 = 64 * u + m[2]
    x3 = 64 * t2
    z = 64 * (64 * s_k + m[0]) - taps[0] * x1 - taps[1] * x2
    tb = [clip(rnd(z + taps[1] * x3, 12), -512, 511), clip(rnd(z - taps[1] * x3, 12), -512, 511)]
    return {"singular": None, "values": (taps[0], taps[1], add, weight, tb[0], tb[1]),
            "shifts": tuple(shifts)}


def pending_fields(mean, second):
    """The pending register's fields in 1/256 of real moments."""
    fields = [int(round(value * 2 ** PENDING_FRACTION)) for value in mean]
    fields += [int(round(second[i, j] * 2 ** PENDING_FRACTION)) for i, j, _ in FIELDS[3:]]
    return fields


def solve(mean, second, target, context):
    """Float solve of one context's moments.

    Returns (entries, singular), where entries lists the store entries the
    engine may write (none for a certain singular case, one for a clear
    case, and an entry next to None where the decision may go either way).
    """
    # the numerator guard is decided by the integer steps, so it has no border
    if integer_solve(pending_fields(mean, second), target, context)["singular"] == "numerator":
        return [], True
    cov = second - np.outer(mean, mean)
    c11, c22, c12 = cov[1, 1], cov[2, 2], cov[1, 2]
    if c11 <= 0.0 or c22 <= 0.0:
        return [], True
    rho2 = c12 * c12 / (c11 * c22)
    border = BORDER_RHO[0] ** 2 <= rho2 <= BORDER_RHO[1] ** 2
    if rho2 >= SINGULAR_RHO2 and not border:
        return [], True
    lower = cov[1:, 1:]
    taps = np.linalg.solve(lower, cov[1:, 0])
    variance = cov[0, 0] - taps @ cov[1:, 0]
    bias = mean[0] - taps[0] * mean[1] - taps[1] * mean[2]
    outside = any(t < TAP_LIMITS[0] or t > TAP_LIMITS[1] for t in taps)
    near = any(t < TAP_LIMITS[0] + TAP_BORDER or t > TAP_LIMITS[1] - TAP_BORDER for t in taps)
    tb = []
    ideal = [ideal_triplet(2 * context + d, target) for d in range(2)]
    for s0, s1, s2 in ideal:
        tb.append(s0 - taps[0] * s1 - taps[1] * s2 + bias)
    entry = {"kind": "float", "p1": float(taps[0]), "p2": float(taps[1]),
             "variance": float(max(variance, 1e-6)), "tb": tb,
             "gain": float(max(cov[0, 0], 0.0) / max(variance, 1e-6)),
             "ideal": ideal, "mean": [float(value) for value in mean]}
    if border or near or outside or rho2 >= SINGULAR_RHO2:
        return [entry, None], False
    return [entry], False


def refresh_entry(entry, context, delta):
    """Entry after a target refresh with the change (dT1, dT2) of a commit."""
    d1, d2 = delta
    out = dict(entry)
    tb = []
    for d in range(2):
        a = branch_bits(2 * context + d)
        change = [d1 * a[lag + 1] + d2 * a[lag + 2] for lag in range(3)]
        if entry["kind"] == "exact":
            p1, p2 = entry["p1"] / 64.0, entry["p2"] / 64.0
        else:
            p1, p2 = entry["p1"], entry["p2"]
        moved = entry["tb"][d] + change[0] - p1 * change[1] - p2 * change[2]
        if entry["kind"] == "exact":
            moved = clip(int(math.floor(moved + 0.5)), -512, 511)
        tb.append(moved)
        if "ideal" in entry:
            ideal = out.setdefault("moved_ideal", [list(triplet) for triplet in entry["ideal"]])
            ideal[d] = [value + step for value, step in zip(entry["ideal"][d], change)]
    out["tb"] = tb
    if entry["kind"] == "float":
        # the design rounds each move of a solved entry once more
        out["slack"] = entry.get("slack", 0.0) + 0.5
    if "moved_ideal" in out:
        out["ideal"] = out.pop("moved_ideal")
    return out


def taps_of(entries):
    """P1 and P2 of a store's candidate entries, as the store would hold them."""
    return [(entry["kind"], entry["p1"], entry["p2"]) for entry in entries if entry is not None]


def register_commits(registers, slot, releases):
    """(landing cycle, context, P1, P2, ADD, WEIGHT, TB0, TB1) of every
    DET_COMMIT request: it reaches the store in the track's next slot after
    the request, with the stage registers of the request's cycle. The slot
    phase restarts at every release in releases."""
    offsets = (regmap.DET_STAGE_P1, regmap.DET_STAGE_P2, regmap.DET_STAGE_ADD,
               regmap.DET_STAGE_WEIGHT, regmap.DET_STAGE_TB0, regmap.DET_STAGE_TB1)
    out = []
    for cycle, data in registers.command_writes(regmap.DET_COMMIT):
        p1, p2, add, weight, tb0, tb1 = (registers.value(offset, cycle) for offset in offsets)
        release = max(start for start in releases if start <= cycle)
        landing = cycle + 1
        while (landing - release + 3) % 4 != slot:
            landing += 1
        out.append((landing, (data & 0xF, sfield(p1, 0, 8), sfield(p2, 0, 8), field(add, 0, 8),
                              field(weight, 0, 8), sfield(tb0, 0, 10), sfield(tb1, 0, 10))))
    return out


class ResetRegisters:
    """One track's registers across block resets.

    stretches lists (assert cycle, TrackRegisters) in order, the first with
    assert cycle None. A block reset puts every register back to its reset
    value from its assert cycle on, so each stretch holds only the writes
    made after its release.
    """

    def __init__(self, stretches):
        self.stretches = stretches

    def _stretch(self, cycle):
        chosen = self.stretches[0][1]
        for asserted, registers in self.stretches[1:]:
            if cycle >= asserted:
                chosen = registers
        return chosen

    def value(self, offset, cycle):
        return self._stretch(cycle).value(offset, cycle)

    def changes(self, offset):
        out = []
        for asserted, registers in self.stretches:
            if asserted is not None:
                out.append((asserted, registers.reset[offset]))
            out += registers.changes(offset)
        return out

    def command_writes(self, key):
        return [write for _, registers in self.stretches for write in registers.command_writes(key)]


def reset_registers(params, writes, resets, lane, slot):
    """ResetRegisters of one track from the APB writes and the block resets
    after the first, as (assert cycle, release cycle)."""
    bounds = [(None, None)] + sorted(resets)
    stretches = []
    for index, (asserted, released) in enumerate(bounds):
        end = bounds[index + 1][0] if index + 1 < len(bounds) else None
        kept = [write for write in writes if (released is None or write[0] >= released)
                and (end is None or write[0] < end)]
        stretches.append((asserted, regmap.RegisterReplay(*params, kept).track(lane, slot)))
    return ResetRegisters(stretches)


class StatTrack:
    """One track of the engine. Feed it events in cycle order."""

    def __init__(self, registers, slot, first_release=0, fixed_moments=False):
        self.registers = registers
        self.slot = slot
        self.fixed_moments = fixed_moments
        self.writes = []
        self.commit_points = []
        self.races = {"moved": 0, "kept": 0}
        self.singular_cycles = []
        self.updates = 0
        self.adapting = 0
        self.lost_pending = 0
        self.arms = []
        self.block_reset(first_release)

    # state
    def block_reset(self, release):
        self.release = release
        self.bits = [-1, -1, -1]
        self.residuals = [0, 0]
        self.freezes = [False, False]
        self.fill = 0
        self.fill_clear_at = None
        self.acc = None
        self.committed = None
        self.counter = 0
        self.commits = []
        self.mean = np.zeros((NUM_CONTEXTS, 3))
        self.second = np.zeros((NUM_CONTEXTS, 3, 3))
        self.count = np.zeros(NUM_CONTEXTS, dtype=int)
        self.fixed = np.zeros((NUM_CONTEXTS, len(FIELDS)), dtype=np.int64)
        self.pending = None
        self.pending_lock = None
        self.refresh_left = 0
        self.refresh_next = 0
        self.refresh_delta = (0, 0)
        self.refresh_from = 0
        self.refresh_taps = {}
        self.store = [[zero_entry()] for _ in range(NUM_CONTEXTS)]
        self.singular_sure = 0
        self.singular_maybe = 0
        self.epoch = getattr(self, "epoch", 0) + 1
        self.ctx_reset_at = None

    def value(self, offset, cycle):
        return self.registers.value(offset, cycle)

    def committed_at(self, cycle):
        target = None
        for when, value in self.commits:
            if when <= cycle:
                target = value
        if target is None:
            return target_of(self.value(regmap.DET_TARGET, cycle))
        return target

    def enable_dropped(self, start, stop):
        """ENABLE was low at some cycle in (start, stop]."""
        if self.value(regmap.TRK_CTRL, start + 1) & 1 == 0:
            return True
        for when, data in self.registers.changes(regmap.TRK_CTRL):
            if start < when <= stop and data & 1 == 0:
                return True
        return False

    def word(self, cycle, bit, y, flags, train, train_bit, hold, last_cycle, schedule):
        if last_cycle is None or self.enable_dropped(last_cycle, cycle):
            self.bits = [-1, -1, -1]
            self.residuals = [0, 0]
            self.freezes = [False, False]
            self.fill = 0
        # a context reset before this word has cleared the fill count
        if self.fill_clear_at is not None and self.fill_clear_at < cycle:
            self.fill = 0
            self.fill_clear_at = None
        cfg = stat_config(self.value(regmap.STAT_CFG, cycle))
        ctrl = self.value(regmap.TRK_CTRL, cycle)
        det_target = target_of(self.value(regmap.DET_TARGET, cycle))
        if not cfg["tgt_en"] or self.acc is None:
            self.acc = [float(det_target[1]), float(det_target[2])]
            self.committed = det_target
            self.counter = 0
        if cfg["tgt_en"]:
            self.committed = (det_target[0],) + tuple(self.committed[1:])

        a_k = 1 if (train_bit if train else bit) else -1
        a1, a2, a3 = self.bits
        t0, t1, t2 = self.committed
        s_k = a_k * t0 + a1 * t1 + a2 * t2
        r_k = clip(y - s_k, -RESIDUAL_MAX, RESIDUAL_MAX)
        context = (8 if a_k > 0 else 0) | (4 if a1 > 0 else 0) | (2 if a2 > 0 else 0) | (
            1 if a3 > 0 else 0)
        freeze = bool(flags >> FLAG_FREEZE & 1)
        adapt = (self.fill == FILL_FULL and not freeze and not any(self.freezes)
                 and not (ctrl >> regmap.CTRL_ADAPT_HOLD & 1) and not hold)
        if adapt:
            self.adapting += 1

        if cfg["tgt_en"]:
            if adapt:
                step = 2.0 ** -cfg["mu"]
                self.acc[0] = clip(self.acc[0] + a1 * r_k * step, -128.0, ACC_MAX)
                self.acc[1] = clip(self.acc[1] + a2 * r_k * step, -128.0, ACC_MAX)
            self.counter = (self.counter + 1) % TARGET_PERIOD
            if self.counter == 0:
                new = tuple(clip(int(math.floor(value + 0.5)), -128, 127) for value in self.acc)
                if new != tuple(self.committed[1:]):
                    delta = (new[0] - self.committed[1], new[1] - self.committed[2])
                    self.committed = (self.committed[0],) + new
                    self.commits.append((cycle + COMMIT_DELAY, self.committed))
                    if cfg["ctx_en"]:
                        self.refresh_left = NUM_CONTEXTS
                        self.refresh_next = 0
                        self.refresh_delta = delta
                        self.refresh_from = cycle + COMMIT_DELAY

        dropped = self.ctx_reset_at is not None and cycle <= self.ctx_reset_at < cycle + PENDING_DELAY
        if adapt and cfg["ctx_en"] and not dropped:
            vector = np.array([r_k, self.residuals[0], self.residuals[1]], dtype=float)
            n = int(self.count[context])
            weight = 2.0 ** -forgetting_shift(n, cfg["k"])
            self.mean[context] += weight * (vector - self.mean[context])
            self.second[context] += weight * (np.outer(vector, vector) - self.second[context])
            self.fixed[context] = fixed_update(self.fixed[context], vector.astype(int),
                                               forgetting_shift(n, cfg["k"]))
            self.count[context] = min(n + 1, COUNT_MAX)
            self.updates += 1
            if self.count[context] >= cfg["min_count"]:
                if self.fixed_moments:
                    mean, second = fixed_to_real(self.fixed[context])
                else:
                    mean, second = self.mean[context].copy(), self.second[context].copy()
                schedule(cycle + PENDING_DELAY, 3, "pending", (self.epoch, context, mean, second))

        # The count starts at a training word that is not held. A context
        # reset in this word's cycle clears it after the word has used it.
        if self.fill_clear_at == cycle:
            self.fill = 0
            self.fill_clear_at = None
        elif self.fill > 0 or (train and not hold):
            if self.fill == 0:
                self.arms.append(cycle)
            self.fill = min(FILL_FULL, self.fill + 1)
        self.bits = [a_k, a1, a2]
        self.residuals = [r_k, self.residuals[0]]
        self.freezes = [freeze, self.freezes[0]]

    def set_pending(self, cycle, data):
        epoch, context, mean, second = data
        if epoch != self.epoch:
            return
        if self.pending_lock is not None and self.pending_lock <= cycle <= self.pending_lock + PENDING_LOCK:
            self.lost_pending += 1
            return
        self.pending = (context, mean, second)

    def job(self, cycle, schedule):
        cfg = stat_config(self.value(regmap.STAT_CFG, cycle))
        if not cfg["ctx_en"]:
            return
        if self.refresh_left > 0 and cycle >= self.refresh_from:
            for index in range(min(REFRESH_PER_TURN, self.refresh_left)):
                context = self.refresh_next
                self.refresh_next += 1
                self.refresh_left -= 1
                read = cycle + REFRESH_READ + REFRESH_SPACING * index
                schedule(read, 1, "refresh_taps", (self.epoch, context))
                schedule(read + REFRESH_WRITE, 1, "refresh", (self.epoch, context,
                                                              self.refresh_delta))
            return
        if self.pending is None:
            return
        context, mean, second = self.pending
        self.pending = None
        self.pending_lock = cycle
        target = self.committed_at(cycle + JOB_TARGET)
        entries, singular = solve(mean, second, target, context)
        schedule(cycle + JOB_WRITE, 1, "write", (self.epoch, context, entries, singular))

    def refresh_read_taps(self, data):
        epoch, context = data
        if epoch == self.epoch:
            self.refresh_taps[context] = self.store[context]

    def refresh_read(self, cycle, data):
        """Write phase of a refresh: the entry moves by the change, unless a
        commit changed its taps since the read, when the store's values are
        written back as they are."""
        epoch, context, delta = data
        if epoch != self.epoch:
            return
        early = self.refresh_taps.pop(context, None)
        read = cycle - REFRESH_WRITE
        raced = any((when, context) in self.commit_points for when in (read, read + FRAME))
        if early is None or taps_of(early) != taps_of(self.store[context]):
            if raced:
                self.races["kept"] += 1
            entries = [dict(entry) for entry in self.store[context]]
            self.apply_write(cycle, (epoch, context, entries, False))
            return
        if raced:
            self.races["moved"] += 1
        entries = [refresh_entry(entry, context, delta) for entry in self.store[context]]
        self.apply_write(cycle, (epoch, context, entries, False))

    def register_commit(self, cycle, data, schedule):
        """A DET_COMMIT that reaches the store in the track's slot, behind an
        engine write of the same cycle."""
        if self.writes and self.writes[-1][0] == cycle and self.writes[-1][2] is not None:
            schedule(cycle + FRAME, 5, "regcommit", data)
            return
        context, p1, p2, add, weight, tb0, tb1 = data
        self.store[context] = [{"kind": "exact", "p1": p1, "p2": p2, "add": add,
                                "weight": weight, "tb": [tb0, tb1]}]
        self.commit_points.append((cycle, context))

    def apply_write(self, cycle, data):
        epoch, context, entries, singular = data
        if epoch != self.epoch:
            return
        if singular:
            self.singular_sure += 1
            self.singular_cycles.append((cycle, context, True))
            self.writes.append((cycle, context, None))
            return
        if None in entries:
            self.singular_maybe += 1
            self.singular_cycles.append((cycle, context, False))
            kept = [entry for entry in entries if entry is not None]
            self.store[context] = self.store[context] + kept
        else:
            self.store[context] = entries
        self.writes.append((cycle, context, entries))

    def context_reset(self, cycle):
        self.count[:] = 0
        self.pending = None
        self.refresh_left = 0
        self.epoch += 1
        self.ctx_reset_at = cycle
        self.fill_clear_at = cycle
        # the store takes the engine's committed target, which is what the
        # detector sees in place of DET_TARGET
        det_cfg = self.value(regmap.DET_CFG, cycle)
        target = self.committed_at(cycle)
        self.store = [[euclid_entry(det_cfg, target, c)] for c in range(NUM_CONTEXTS)]


def job_offsets(slot):
    """Cycles after a reset release, modulo ROUND, in which the track's jobs start.

    The detector input carries slot (d + 3) mod 4 in cycle d after the release.
    The frame counter advances after every cycle with slot 3 and wraps after
    TURN_FRAMES frames, and the turn counter advances when it wraps.
    """
    offsets = []
    for d in range(ROUND):
        frames = (d + 3) // 4
        if (d + 3) % 4 == slot and frames % TURN_FRAMES == 0 and (frames // TURN_FRAMES) % 4 == slot:
            offsets.append(d)
    return offsets


def run_track(registers, slot, words, resets, end_cycle, reads=(), fixed_moments=False):
    """Runs one track's engine words; returns the model track and the store
    candidates at every read as {cycle: store copy}."""
    track = StatTrack(registers, slot, fixed_moments=fixed_moments)
    events = []
    order = [0]

    def schedule(cycle, priority, kind, data=None):
        order[0] += 1
        heapq.heappush(events, (cycle, priority, order[0], kind, data))

    releases = [0] + [release for _, release in resets]
    asserts = [None] + [asserted for asserted, _ in resets]
    for index, release in enumerate(releases):
        stop = releases[index + 1] if index + 1 < len(releases) else end_cycle + JOB_WRITE + ROUND
        if index > 0:
            schedule(asserts[index], 0, "reset", release)
        for offset in job_offsets(slot):
            for start in range(release + offset, stop, ROUND):
                if index + 1 < len(releases) and start >= asserts[index + 1]:
                    break
                schedule(start, 2, "job")
    for cycle, data in registers.command_writes(regmap.CTRL_CTX_RESET):
        schedule(cycle, 0, "ctx_reset")
    for cycle, data in register_commits(registers, slot, releases):
        schedule(cycle, 5, "regcommit", data)
    for row in words:
        schedule(row[0], 4, "word", row)
    for cycle in reads:
        schedule(cycle, 9, "read", cycle)

    snapshots = {}
    last = None
    while events:
        cycle, _, _, kind, data = heapq.heappop(events)
        if kind == "reset":
            track.block_reset(data)
            last = None
        elif kind == "ctx_reset":
            track.context_reset(cycle)
        elif kind == "job":
            track.job(cycle, schedule)
        elif kind == "pending":
            track.set_pending(cycle, data)
        elif kind == "write":
            track.apply_write(cycle, data)
        elif kind == "refresh_taps":
            track.refresh_read_taps(data)
        elif kind == "refresh":
            track.refresh_read(cycle, data)
        elif kind == "regcommit":
            track.register_commit(cycle, data, schedule)
        elif kind == "word":
            _, _, bit, y, flags, train, train_bit, hold = data
            track.word(cycle, bit, y, flags, train, train_bit, hold, last, schedule)
            last = cycle
        elif kind == "read":
            snapshots[cycle] = ([list(entries) for entries in track.store],
                                track.singular_sure, track.singular_maybe)
    return track, snapshots


# comparison of a store entry read from the design with the model's candidates
def weight_value(code):
    return (code & 0xF) * 2.0 ** -(code >> 4 & 0xF)


def rounded_tap_tb(entry, branch, p1, p2):
    """T_b of a float solve evaluated with the taps P1/64 and P2/64 that the
    store holds, as the solver forms it. An entry made by a refresh keeps its
    own T_b."""
    if "ideal" not in entry:
        return entry["tb"][branch]
    s0, s1, s2 = entry["ideal"][branch]
    m0, m1, m2 = entry["mean"]
    tap1, tap2 = p1 / 64.0, p2 / 64.0
    return s0 - tap1 * s1 - tap2 * s2 + m0 - tap1 * m1 - tap2 * m2


FIELD_NAMES = ("P1", "P2", "ADD", "WEIGHT", "TB0", "TB1")


def field_problems(seen, entry):
    """{field index: reason} of the fields of a read entry that differ from a
    model candidate."""
    p1, p2, add, weight, tb0, tb1 = seen
    if entry["kind"] == "exact":
        expected = (entry["p1"], entry["p2"], entry["add"], entry["weight"], *entry["tb"])
        return {index: f"{FIELD_NAMES[index]} {value} for exactly {want}"
                for index, (value, want) in enumerate(zip(seen, expected)) if value != want}
    problems = {}
    for index, value, tap in ((0, p1, entry["p1"]), (1, p2, entry["p2"])):
        if abs(value - clip(64.0 * tap, -128.0, 127.0)) > TOL_TAP:
            problems[index] = f"{FIELD_NAMES[index]} {value} for 64p = {64.0 * tap:.2f}"
    for index, value, float_tb in ((4, tb0, rounded_tap_tb(entry, 0, p1, p2)),
                                   (5, tb1, rounded_tap_tb(entry, 1, p1, p2))):
        if abs(value - clip(float_tb, -512.0, 511.0)) > TOL_TB + entry.get("slack", 0.0):
            problems[index] = f"{FIELD_NAMES[index]} {value} for {float_tb:.2f}"
    variance = entry["variance"]
    gain = entry["gain"]
    add_float = clip(16.0 * math.log(16.0 * variance), 0.0, 255.0)
    if variance < SMALL_VARIANCE:
        add_ok = add <= 16.0 * math.log(16.0 * SMALL_VARIANCE) + SMALL_VARIANCE_ADD
    else:
        add_ok = abs(add - add_float) <= TOL_ADD + gain / 16.0
    if not add_ok:
        problems[2] = f"ADD {add} for {add_float:.2f}"
    weight_float = min(WEIGHT_MAX, 16.0 / variance)
    if abs(weight_value(weight) - weight_float) > (TOL_WEIGHT + gain / 256.0) * weight_float:
        problems[3] = f"weight {weight_value(weight):.4f} for {weight_float:.4f}"
    return problems


def entry_matches(seen, entry):
    """Why a read entry differs from a model candidate, or None when it matches."""
    problems = field_problems(seen, entry)
    return "; ".join(problems[index] for index in sorted(problems)) if problems else None


def read_back_problem(seen, stores):
    """Why the six fields of one context, each read at its own cycle, differ
    from the store. stores holds the model's candidates at each field's read.
    When a write lands between the reads, each field is judged against the
    candidates of its own read."""
    if all(store == stores[0] for store in stores):
        reasons = [entry_matches(seen, entry) for entry in stores[0]]
        return None if any(reason is None for reason in reasons) else reasons[-1]
    for index, candidates in enumerate(stores):
        found = [field_problems(seen, entry).get(index) for entry in candidates]
        if all(reason is not None for reason in found):
            return found[-1]
    return None


def read_stat_dump(path):
    words, ports, writes, events = [], [], [], []
    for number, text in dumps._lines(path):
        parts = text.split()
        try:
            values = [int(value) for value in parts[1:]]
        except ValueError:
            raise dumps.DumpError(f"{os.path.basename(path)}:{number}: not a number") from None
        kind = parts[0]
        if kind in ("w", "p") and len(values) == 8:
            (words if kind == "w" else ports).append(tuple(values))
        elif kind == "s" and len(values) == 9:
            writes.append(tuple(values))
        elif kind == "e" and len(values) == 2:
            events.append(tuple(values))
        else:
            raise dumps.DumpError(f"{os.path.basename(path)}:{number}: cannot read '{text}'")
    return words, ports, writes, events


def read_store_reads(path):
    """stat_reads.txt: {(cycle of the count read, track): (contexts, tbs, singular
    count)}, with each context field and T_b as (cycle of its read, value)."""
    reads = {}
    current = {}
    for number, text in dumps._lines(path):
        parts = text.split()
        if len(parts) != 6 or parts[2] not in ("ctx", "tb", "count"):
            raise dumps.DumpError(f"stat_reads.txt:{number}: cannot read '{text}'")
        cycle, track, index, part, value = (int(parts[0]), int(parts[1]), int(parts[3]),
                                            int(parts[4]), int(parts[5]))
        entry = current.setdefault(track, {"ctx": {}, "tb": {}})
        if parts[2] == "ctx":
            entry["ctx"][(index, part)] = (cycle, value)
        elif parts[2] == "tb":
            entry["tb"][index] = (cycle, value)
        else:
            reads[(cycle, track)] = (entry["ctx"], entry["tb"], value)
            del current[track]
    if current:
        raise dumps.DumpError("stat_reads.txt: a store read ends without its count")
    return reads


def seen_entry(ctx, tb, context):
    """The six fields of a context as read, and the cycle of each read."""
    reads = [ctx[(context, part)] for part in range(4)] + [tb[2 * context], tb[2 * context + 1]]
    values = [value for _, value in reads]
    seen = (sfield(values[0], 0, 8), sfield(values[1], 0, 8), field(values[2], 0, 8),
            field(values[3], 0, 8), sfield(values[4], 0, 10), sfield(values[5], 0, 10))
    return seen, [cycle for cycle, _ in reads]


def check_dir(testdir, use_port=False, verbose=False, fixed_moments=True):
    """Compares a test's store reads and store writes with the model.

    Returns (number of checks, list of problems)."""
    (lanes, tracks_per_lane, fir_taps), writes = dumps.read_regs(
        os.path.join(testdir, "regs.txt"))
    resets = dumps.read_resets(os.path.join(testdir, "resets.txt"))
    # one lane's engine is dumped, as stat_l<L>.txt
    names = sorted(name for name in os.listdir(testdir) if re.match(r"^stat_l\d+\.txt$", name))
    if len(names) != 1:
        return 0, [f"expected one engine dump stat_l<L>.txt, found {names or 'none'}"]
    lane = int(names[0][len("stat_l"):-len(".txt")])
    words, ports, store_writes, events = read_stat_dump(os.path.join(testdir, names[0]))
    reads = read_store_reads(os.path.join(testdir, "stat_reads.txt"))
    stream = ports if use_port else words
    if not stream:
        return 0, ["the engine dump holds no decision word"]
    if not reads:
        return 0, ["no store was read back"]
    end_cycle = max(row[0] for row in stream)
    dump_end = max([end_cycle] + [row[0] for row in words + ports + store_writes + events])
    end_cycle = max([end_cycle] + [cycle for cycle, _ in reads])
    problems = []
    checks = 0
    races = {"moved": 0, "kept": 0}
    for slot in range(tracks_per_lane):
        track_words = [row for row in stream if row[1] == slot]
        read_cycles = sorted(cycle for cycle, track in reads if track == slot)
        if not track_words and not read_cycles:
            continue
        field_cycles = {cycle for key, (ctx, tb, _) in reads.items() if key[1] == slot
                        for cycle, _ in list(ctx.values()) + list(tb.values())}
        registers = reset_registers((lanes, tracks_per_lane, fir_taps), writes, resets,
                                    lane, slot)
        model, snapshots = run_track(registers, slot, track_words, resets,
                                     end_cycle, sorted(field_cycles | set(read_cycles)),
                                     fixed_moments)
        if verbose:
            print(f"track {slot}: {len(track_words)} words, {model.adapting} adapting, "
                  f"{model.updates} context updates, {len(model.writes)} jobs written or "
                  f"singular, {model.singular_sure} singular, {model.singular_maybe} either way")
        for cycle in read_cycles:
            ctx, tb, count = reads[(cycle, slot)]
            _, sure, maybe = snapshots[cycle]
            for context in range(NUM_CONTEXTS):
                seen, cycles = seen_entry(ctx, tb, context)
                reason = read_back_problem(seen, [snapshots[at][0][context] for at in cycles])
                checks += 1
                if reason is not None:
                    problems.append(f"track {slot} read at cycles {cycles[0]} to {cycles[-1]}, "
                                    f"context {context}: P1 P2 ADD WEIGHT TB0 TB1 = {seen}: "
                                    f"{reason}")
            checks += 1
            if not min(sure, 255) <= count <= min(sure + maybe, 255):
                problems.append(f"track {slot} read at cycle {cycle}: SINGULAR count {count}, "
                                f"model {sure} certain and {maybe} either way")
        # the dump ends with the store read-back, and a refresh may still write after it
        dumped = [row for row in model.writes if row[0] <= dump_end]
        problems += compare_writes(dumped, slot, store_writes, events, verbose)
        checks += len(dumped)
        races["moved"] += model.races["moved"]
        races["kept"] += model.races["kept"]
    # a test that times register commits into refreshes names the outcomes
    # that it must have produced
    path = os.path.join(testdir, "stat_races.txt")
    if os.path.exists(path):
        print(f"stat: register commits between a refresh's reads: {races['moved']} moved by "
              f"the refresh, {races['kept']} kept as committed")
        with open(path, encoding="ascii") as handle:
            for outcome in handle.read().split():
                checks += 1
                if races.get(outcome, 0) == 0:
                    problems.append(f"no register commit met a refresh with the outcome '{outcome}'")
    return checks, problems


def compare_writes(model_writes, slot, store_writes, events, verbose):
    """Every store write and SINGULAR event of the track against the model's
    jobs, in cycle and context."""
    problems = []
    expected = {cycle: (context, entries) for cycle, context, entries in model_writes}
    seen_writes = {row[0]: row for row in store_writes if row[1] == slot}
    seen_events = {row[0] for row in events if row[1] == slot}
    for cycle in sorted(set(expected) | set(seen_writes) | seen_events):
        context, entries = expected.get(cycle, (None, None))
        row = seen_writes.get(cycle)
        if context is None:
            what = f"write of context {row[2]}" if row else "SINGULAR event"
            problems.append(f"track {slot}: {what} in cycle {cycle}, where the model has no job")
            continue
        if entries is None:
            if row is not None or cycle not in seen_events:
                problems.append(f"track {slot}: cycle {cycle} context {context} is singular in "
                                f"the model, seen {'a write' if row else 'no event'}")
            continue
        if row is None:
            if None in entries and cycle in seen_events:
                continue
            problems.append(f"track {slot}: no store write in cycle {cycle}, the model writes "
                            f"context {context}")
            continue
        if row[2] != context:
            problems.append(f"track {slot}: cycle {cycle} writes context {row[2]}, the model "
                            f"context {context}")
            continue
        seen = tuple(row[3:9])
        reasons = [entry_matches(seen, entry) for entry in entries if entry is not None]
        if reasons and all(reason is not None for reason in reasons):
            problems.append(f"track {slot}: write in cycle {cycle} of context {context} "
                            f"{seen}: {reasons[0]}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="test folder with the dumps")
    parser.add_argument("--port", action="store_true",
                        help="take the words at the engine's port instead of the framing output")
    parser.add_argument("--real-moments", action="store_true",
                        help="solve the real moments instead of the pending register's")
    parser.add_argument("--verbose", action="store_true")
    parser.add_argument("--max-problems", type=int, default=30)
    args = parser.parse_args()
    try:
        checks, problems = check_dir(args.dir, args.port, args.verbose,
                                   not args.real_moments)
    except (dumps.DumpError, OSError, KeyError) as error:
        print(f"STAT FAILED: {error}")
        return 1
    for problem in problems[:args.max_problems]:
        print(f"MISMATCH: {problem}")
    if len(problems) > args.max_problems:
        print(f"MISMATCH: {len(problems) - args.max_problems} more")
    print(f"stat: {checks} checks, {len(problems)} problems")
    if checks == 0 or problems:
        print("STAT FAILED")
        return 1
    print("STAT PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())


# error-rate runs: the same engine on a track's whole decision stream, and
# the detector with the parameters in force at each step
RELEASE_STEPS = 104
RELEASE_CYCLES = 10
ENGINE_DELAY = 3


def entry_metric_terms(entry, context):
    """(p1, p2, add, weight, tb0, tb1) of a store entry, in floating point."""
    if entry["kind"] == "exact":
        return (entry["p1"] / 64.0, entry["p2"] / 64.0, float(entry["add"]),
                weight_value(entry["weight"]), float(entry["tb"][0]), float(entry["tb"][1]))
    variance = entry["variance"]
    return (entry["p1"], entry["p2"], 16.0 * math.log(16.0 * variance), 16.0 / variance,
            entry["tb"][0], entry["tb"][1])


def timed_metrics(y, input_cycles, starts, writes, initial):
    """Branch metrics of every step, shape (len(y), 32), with the store that
    the model's writes hold when the step is at the detector input.

    starts marks the first step of every run, where y_k-1 and y_k-2 are zero.
    """
    y = np.asarray(y, dtype=float)
    prev1 = np.concatenate([[0.0], y[:-1]])
    prev2 = np.concatenate([[0.0, 0.0], y[:-2]])
    for index in np.nonzero(starts)[0]:
        prev1[index] = 0.0
        prev2[index] = 0.0
        if index + 1 < len(y):
            prev2[index + 1] = 0.0
    terms = np.array([entry_metric_terms(initial[c], c) for c in range(NUM_CONTEXTS)])
    metrics = np.zeros((len(y), 32))
    order = sorted(writes, key=lambda row: row[0])
    position = 0
    step = 0
    branches = np.arange(32)
    context = branches >> 1
    while step < len(y):
        while position < len(order) and order[position][0] <= input_cycles[step]:
            _, ctx, entries = order[position]
            position += 1
            if entries:
                kept = [entry for entry in entries if entry is not None]
                if kept:
                    terms[ctx] = entry_metric_terms(kept[0], ctx)
        stop = len(y) if position >= len(order) else int(
            np.searchsorted(input_cycles, order[position][0], side="left"))
        stop = max(stop, step + 1)
        p1, p2, add, weight = (terms[context, index] for index in range(4))
        tb = np.where(branches & 1, terms[context, 5], terms[context, 4])
        filtered = (y[step:stop, None] - p1 * prev1[step:stop, None]
                    - p2 * prev2[step:stop, None])
        error = filtered - tb
        metrics[step:stop] = add + weight * error * error
        step = stop
    return metrics


def engine_run(registers, slot, cycles, bits, y, flags, train_mask, train_bits, resets=()):
    """Runs the engine model on a track's decisions. cycles are the cycles in
    which the decisions leave the detector. Returns the model track."""
    words = [(int(cycle) + ENGINE_DELAY, slot, int(bit), int(value), int(flag), int(train),
              int(known), 0)
             for cycle, bit, value, flag, train, known in zip(cycles, bits, y, flags, train_mask,
                                                               train_bits)]
    end = int(cycles[-1]) + ENGINE_DELAY if len(cycles) else 0
    model, _ = run_track(registers, slot, words, list(resets), end)
    return model


def input_cycles_of(cycles):
    """Cycle in which each step was at the detector input: decision j leaves
    ten cycles after the input of step j + 104."""
    cycles = np.asarray(cycles, dtype=np.int64)
    gaps = np.diff(cycles)
    step = float(np.median(gaps)) if len(gaps) else 4.0
    return (cycles - RELEASE_CYCLES - RELEASE_STEPS * step).astype(np.int64)


def run_starts(cycles, factor=50):
    cycles = np.asarray(cycles, dtype=np.int64)
    starts = np.zeros(len(cycles), dtype=bool)
    if len(cycles):
        starts[0] = True
        gaps = np.diff(cycles)
        limit = factor * float(np.median(gaps))
        starts[1:] = gaps > limit
    return starts
