"""Floating-point 16-state detectors for error-rate runs.

We follow the noise-predictive form of the correlation-sensitive metric
(Kavcic and Moura, "Correlation-Sensitive Adaptive Sequence Detection",
Sections II-B and III) with per-context mean and covariance learned from a
known training sequence, as in the probe-storage detector paper (Section
III-D). Contexts are the last four NRZ bits, branches add the fifth.
"""

import numpy as np

NUM_STATES = 16
NUM_BRANCHES = 32
CHUNK = 4096
GUARD = 96

# An unsolved context weighs its error as the Euclidean weight of 1/4 does,
# which stands for this variance, and takes its log term on the same scale
# as the solved contexts (ADD_E of the detector chapter)
EUCLID_VARIANCE = 64.0


def bipolar(bits):
    return 2.0 * np.asarray(bits, dtype=float) - 1.0


def branch_bits(branch):
    """NRZ bits (a_k, a_k-1, a_k-2, a_k-3, a_k-4) of a branch index."""
    context = branch >> 1
    return ((context >> 3) & 1, (context >> 2) & 1, (context >> 1) & 1, context & 1, branch & 1)


def predecessor(branch):
    """State at step k-1 that branch leaves."""
    return (((branch >> 1) & 7) << 1) | (branch & 1)


def ideal_samples(target):
    """Ideal samples (s_k, s_k-1, s_k-2) of every branch, shape (32, 3)."""
    t0, t1, t2 = target
    table = np.zeros((NUM_BRANCHES, 3))
    for branch in range(NUM_BRANCHES):
        x = [2 * bit - 1 for bit in branch_bits(branch)]
        for lag in range(3):
            table[branch, lag] = t0 * x[lag] + t1 * x[lag + 1] + t2 * x[lag + 2]
    return table


def contexts_of(bits):
    """Context index of every step k >= 3 (earlier steps get -1)."""
    bits = np.asarray(bits, dtype=int)
    ctx = np.full(len(bits), -1)
    if len(bits) >= 4:
        ctx[3:] = (bits[3:] << 3) | (bits[2:-1] << 2) | (bits[1:-2] << 1) | bits[:-3]
    return ctx


def ideal_sequence(bits, target):
    x = bipolar(bits)
    t0, t1, t2 = target
    s = t0 * x
    s[1:] += t1 * x[:-1]
    s[2:] += t2 * x[:-2]
    return s


class ContextStatistics:
    """Per-context predictor taps, bias and prediction-error variance."""

    def __init__(self, p1, p2, bias, variance, counts=None):
        self.p1 = np.asarray(p1, dtype=float)
        self.p2 = np.asarray(p2, dtype=float)
        self.bias = np.asarray(bias, dtype=float)
        self.variance = np.asarray(variance, dtype=float)
        self.counts = np.zeros(NUM_STATES, int) if counts is None else np.asarray(counts)

    @classmethod
    def euclidean(cls, variance=EUCLID_VARIANCE):
        zeros = np.zeros(NUM_STATES)
        return cls(zeros, zeros, zeros, np.full(NUM_STATES, variance))


def solve_context(mean, second):
    """Predictor, bias and variance from the mean vector and second moments.

    mean is E[(r_k, r_k-1, r_k-2)] and second is E[r r^T]. Returns
    (p1, p2, bias, variance) or None when the 2x2 system is near singular.
    """
    cov = second - np.outer(mean, mean)
    lower = cov[1:, 1:]
    if abs(np.linalg.det(lower)) < 1e-12 * max(1.0, np.trace(lower) ** 2):
        return None
    p = np.linalg.solve(lower, cov[1:, 0])
    variance = cov[0, 0] - p @ cov[1:, 0]
    bias = mean[0] - p[0] * mean[1] - p[1] * mean[2]
    return p[0], p[1], bias, max(variance, 1e-9)


def train_statistics(y, bits, target, min_count=8, floor=None):
    """Learn context statistics from samples y of known bits.

    Contexts seen fewer than min_count times keep Euclidean parameters with
    the mean residual variance of the trained contexts.
    """
    y = np.asarray(y, dtype=float)
    bits = np.asarray(bits, dtype=int)
    residual = y - ideal_sequence(bits, target)
    ctx = contexts_of(bits)
    steps = np.arange(4, len(bits))
    vectors = np.stack([residual[steps], residual[steps - 1], residual[steps - 2]], axis=1)
    p1 = np.zeros(NUM_STATES)
    p2 = np.zeros(NUM_STATES)
    bias = np.zeros(NUM_STATES)
    variance = np.full(NUM_STATES, np.nan)
    counts = np.zeros(NUM_STATES, int)
    for context in range(NUM_STATES):
        rows = vectors[ctx[steps] == context]
        counts[context] = len(rows)
        if len(rows) < min_count:
            continue
        solved = solve_context(rows.mean(axis=0), rows.T @ rows / len(rows))
        if solved is None:
            continue
        p1[context], p2[context], bias[context], variance[context] = solved
    fallback = np.nanmean(variance) if np.any(~np.isnan(variance)) else np.var(residual)
    variance = np.where(np.isnan(variance), fallback, variance)
    if floor is not None:
        variance = np.maximum(variance, floor)
    return ContextStatistics(p1, p2, bias, variance, counts)


class ForgettingTracker:
    """Recursive context statistics with forgetting factor 1 - 2^-k.

    The first update of a context has weight 1 and later ones use
    min(k, ceil(log2(n + 1))), so a fresh context starts as a running mean.
    """

    def __init__(self, k):
        self.k = k
        self.count = np.zeros(NUM_STATES, int)
        self.mean = np.zeros((NUM_STATES, 3))
        self.second = np.zeros((NUM_STATES, 3, 3))

    def update(self, context, vector):
        n = self.count[context]
        shift = min(self.k, int(np.ceil(np.log2(n + 1)))) if n else 0
        weight = 2.0 ** -shift
        self.mean[context] += weight * (vector - self.mean[context])
        self.second[context] += weight * (np.outer(vector, vector) - self.second[context])
        self.count[context] = n + 1

    def statistics(self, min_count=8, variance=EUCLID_VARIANCE):
        result = ContextStatistics.euclidean(variance)
        for context in range(NUM_STATES):
            if self.count[context] < min_count:
                continue
            solved = solve_context(self.mean[context], self.second[context])
            if solved is not None:
                (result.p1[context], result.p2[context], result.bias[context],
                 result.variance[context]) = solved
        result.counts = self.count.copy()
        return result


def branch_metric_table(y, target, stats, euclid=False):
    """Branch metrics of every step, shape (len(y), 32).

    Steps 0 and 1 have no full history, so they use zeros for y_k-1 and
    y_k-2, which the detector's start-up shares.
    """
    y = np.asarray(y, dtype=float)
    prev1 = np.concatenate([[0.0], y[:-1]])
    prev2 = np.concatenate([[0.0, 0.0], y[:-2]])
    ideal = ideal_samples(target)
    context = np.arange(NUM_BRANCHES) >> 1
    if euclid:
        error = y[:, None] - ideal[None, :, 0]
        return error * error
    p1 = stats.p1[context]
    p2 = stats.p2[context]
    error = ((y[:, None] - ideal[None, :, 0])
             - p1 * (prev1[:, None] - ideal[None, :, 1])
             - p2 * (prev2[:, None] - ideal[None, :, 2])
             - stats.bias[context])
    variance = stats.variance[context]
    return np.log(variance) + error * error / variance


def viterbi(metrics):
    """Hard decisions of a 16-state trellis over metrics of shape (steps, 32).

    Long runs are cut into chunks with guard bands on both sides and the
    chunks run side by side, so a decision can differ from a full-length
    run only where a survivor has not merged within the guard band.
    """
    steps = len(metrics)
    if steps == 0:
        return np.zeros(0, dtype=int)
    starts = list(range(0, steps, CHUNK))
    spans = [(max(0, start - GUARD), min(steps, start + CHUNK + GUARD)) for start in starts]
    length = max(stop - begin for begin, stop in spans)
    batch = np.zeros((len(spans), length, NUM_BRANCHES))
    valid = np.zeros((len(spans), length), dtype=bool)
    for index, (begin, stop) in enumerate(spans):
        batch[index, :stop - begin] = metrics[begin:stop]
        valid[index, :stop - begin] = True
    decided = _viterbi_batch(batch, valid)
    bits = np.zeros(steps, dtype=int)
    for index, start in enumerate(starts):
        begin = spans[index][0]
        stop = min(steps, start + CHUNK)
        bits[start:stop] = decided[index, start - begin:stop - begin]
    return bits


def _viterbi_batch(batch, valid):
    chunks, length, _ = batch.shape
    pred = np.array([predecessor(branch) for branch in range(NUM_BRANCHES)])
    path = np.zeros((chunks, NUM_STATES))
    choice = np.zeros((chunks, length, NUM_STATES), dtype=np.int8)
    for step in range(length):
        candidate = path[:, pred] + batch[:, step]
        pair = candidate.reshape(chunks, NUM_STATES, 2)
        pick = (pair[:, :, 1] < pair[:, :, 0]).astype(np.int8)
        best = np.where(pick, pair[:, :, 1], pair[:, :, 0])
        live = valid[:, step][:, None]
        path = np.where(live, best - best.min(axis=1, keepdims=True), path)
        choice[:, step] = np.where(live, pick, 0)
    state = np.argmin(path, axis=1)
    bits = np.zeros((chunks, length), dtype=int)
    rows = np.arange(chunks)
    for step in range(length - 1, -1, -1):
        bits[:, step] = state >> 3
        oldest = choice[rows, step, state]
        state = np.where(valid[:, step], ((state & 7) << 1) | oldest, state)
    return bits


def detect(y, target, stats=None, euclid=False):
    """Decisions of the noise-predictive detector, or the Euclidean one."""
    if stats is None:
        stats = ContextStatistics.euclidean()
    return viterbi(branch_metric_table(y, target, stats, euclid))
