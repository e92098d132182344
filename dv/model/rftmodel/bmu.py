"""Branch metrics and the parameter store, per the detector chapter."""

import math
from dataclasses import dataclass, field as dataclass_field

from .fixed import field, sfield

NUM_CTX = 16
NUM_BRANCH = 32
BM_MAX = 4095
E_MAX = 127
TB_MIN = -512
TB_MAX = 511


def target_fields(det_target):
    """(T0, T1, T2) from a DET_TARGET value."""
    return tuple(sfield(det_target, 8 * index, 8) for index in range(3))


def branch_sign(branch, bit):
    """Bit `bit` of a branch index as +1 or -1."""
    return 1 if (branch >> bit) & 1 else -1


def ideal(branch, newest, target):
    """Ideal sample of the three bits of branch ending at bit `newest`."""
    t0, t1, t2 = target
    return (branch_sign(branch, newest) * t0 + branch_sign(branch, newest - 1) * t1
            + branch_sign(branch, newest - 2) * t2)


def add_euclid(mantissa, shift):
    """ADD_E of the Euclidean weight M*2^-S, 16 ln(16 sigma_E^2) with
    sigma_E^2 = 16*2^S/M, from the detector chapter's tables."""
    if mantissa == 0:
        return 0
    lne = round(128.0 * math.log(2.0) * (8 + shift))
    lnm = round(128.0 * math.log(mantissa))
    return min(255, max(0, (lne - lnm + 4) // 8))


@dataclass
class Store:
    """One track's parameter store, every value as its register field."""

    p1: list = dataclass_field(default_factory=lambda: [0] * NUM_CTX)
    p2: list = dataclass_field(default_factory=lambda: [0] * NUM_CTX)
    add: list = dataclass_field(default_factory=lambda: [0] * NUM_CTX)
    weight: list = dataclass_field(default_factory=lambda: [0] * NUM_CTX)
    tb: list = dataclass_field(default_factory=lambda: [0] * NUM_BRANCH)

    def commit(self, context, p1, p2, add, weight, tb0, tb1):
        """Store the six stage register values into context and its two branches."""
        self.p1[context] = sfield(p1, 0, 8)
        self.p2[context] = sfield(p2, 0, 8)
        self.add[context] = field(add, 0, 8)
        self.weight[context] = field(weight, 0, 8)
        self.tb[2 * context] = sfield(tb0, 0, 10)
        self.tb[2 * context + 1] = sfield(tb1, 0, 10)

    def load_euclidean(self, det_cfg, det_target):
        """Euclidean-equivalent values in every context, as a context reset loads them.

        P1 = P2 = 0, ADD = ADD_E, WEIGHT = EUCLID_WSHIFT:EUCLID_WMANT of
        DET_CFG, and T_b = the ideal sample of branch b from DET_TARGET.
        """
        taps = target_fields(det_target)
        self.p1 = [0] * NUM_CTX
        self.p2 = [0] * NUM_CTX
        self.add = [add_euclid(field(det_cfg, 4, 4), field(det_cfg, 8, 4))] * NUM_CTX
        self.weight = [field(det_cfg, 4, 8)] * NUM_CTX
        self.tb = [ideal(branch, 4, taps) for branch in range(NUM_BRANCH)]

    def copy(self):
        return Store(list(self.p1), list(self.p2), list(self.add), list(self.weight),
                     list(self.tb))


def _store_fields(store):
    if isinstance(store, Store):
        return store.p1, store.p2, store.add, store.weight, store.tb
    return store["p1"], store["p2"], store["add"], store["weight"], store["tb"]


def branch_metrics(y, y1, y2, store, target, det_cfg, euclid):
    """The 32 branch metrics of one step.

    y, y1, y2 are y_k, y_k-1 and y_k-2. store holds per context P1, P2, ADD,
    WEIGHT (M in bits 3:0, S in bits 7:4) and the 32 T_b, as a Store or a
    dict with keys p1, p2, add, weight, tb. target is DET_TARGET and det_cfg
    DET_CFG (register values); euclid selects the Euclidean mode.
    """
    metrics = []
    if euclid:
        taps = target_fields(target)
        mantissa = field(det_cfg, 4, 4)
        shift = field(det_cfg, 8, 4)
        for branch in range(NUM_BRANCH):
            error = max(-E_MAX, min(E_MAX, y - ideal(branch, 4, taps)))
            metrics.append(min(BM_MAX, (mantissa * error * error) >> shift))
        return metrics
    p1, p2, add, weight, tb = _store_fields(store)
    for branch in range(NUM_BRANCH):
        context = branch >> 1
        filtered = (64 * y - p1[context] * y1 - p2[context] * y2 + 32) >> 6
        error = max(-E_MAX, min(E_MAX, filtered - tb[branch]))
        mantissa = weight[context] & 0xF
        shift = (weight[context] >> 4) & 0xF
        metrics.append(min(BM_MAX, add[context] + ((mantissa * error * error) >> shift)))
    return metrics


def round_half_up(value):
    return math.floor(value + 0.5)


def quantize_context(p1, p2, bias, variance, reference, target, context):
    """Stage register values of one context from float statistics.

    Returns (P1, P2, ADD, WEIGHT, TB0, TB1) as the detector chapter's
    fields give them, with the rounding and clipping it prescribes.
    """
    p1_field = max(-128, min(127, round_half_up(64 * p1)))
    p2_field = max(-128, min(127, round_half_up(64 * p2)))
    add = max(0, min(255, round_half_up(16 * math.log(variance / reference))))
    wanted = 16.0 / variance
    shift = 0
    while shift < 15 and wanted * (1 << shift) < 7.5:
        shift += 1
    mantissa = max(1, min(15, round_half_up(wanted * (1 << shift))))
    tap1 = p1_field / 64.0
    tap2 = p2_field / 64.0
    constants = []
    for oldest in (0, 1):
        branch = 2 * context + oldest
        value = (ideal(branch, 4, target) - tap1 * ideal(branch, 3, target)
                 - tap2 * ideal(branch, 2, target) + bias)
        constants.append(max(TB_MIN, min(TB_MAX, round_half_up(value))))
    return (p1_field & 0xFF, p2_field & 0xFF, add, (shift << 4) | mantissa,
            constants[0] & 0x3FF, constants[1] & 0x3FF)


def store_from_statistics(stats, target):
    """Parameter store from float context statistics (floatdet.ContextStatistics).

    target is (T0, T1, T2). The smallest variance of the track is the
    reference, so the smallest ADD is zero.
    """
    store = Store()
    reference = float(min(stats.variance))
    for context in range(NUM_CTX):
        values = quantize_context(stats.p1[context], stats.p2[context], stats.bias[context],
                                  stats.variance[context], reference, target, context)
        store.commit(context, *values)
    return store
