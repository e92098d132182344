"""Lorentzian channel, least-squares equalizer design and a 4-state Viterbi detector for the convergence test."""

import numpy as np

import eq_model as model

T0 = 40
SPAN = 20


def readback(bits, pw50, amplitude, noise, rng):
    """Bit-rate samples in ADC codes of NRZ bits (+1/-1) through a Lorentzian transition response."""
    transitions = np.diff(np.concatenate([[bits[0]], bits])) / 2.0
    offsets = np.arange(-SPAN, SPAN + 1) + 0.5
    response = 1.0 / (1.0 + (2.0 * offsets / pw50) ** 2)
    clean = np.convolve(transitions, response)[SPAN:SPAN + len(bits)]
    return amplitude * clean + rng.normal(0.0, noise, len(bits))


def to_interpolants(samples):
    return np.clip(np.round(2.0 * samples), -512, 511).astype(int)


def design(samples, bits, taps, delay, ridge=1e-3):
    """Taps (real, on ADC codes) and target (T1, T2) with T0 fixed, by least squares."""
    rows = range(taps + SPAN, len(bits))
    regressors = np.array([samples[k - taps + 1:k + 1][::-1] for k in rows])
    decided = np.array([[bits[k - delay - 1], bits[k - delay - 2]] for k in rows])
    lhs = np.hstack([regressors, -decided])
    rhs = T0 * np.array([bits[k - delay] for k in rows])
    penalty = ridge * len(rhs) * np.diag([1.0] * taps + [0.0, 0.0])
    solution = np.linalg.solve(lhs.T @ lhs + penalty, lhs.T @ rhs)
    return solution[:taps], solution[taps:]


def quantize(weights):
    """FIR_COEF codes (8 fractional bits) of taps that act on ADC codes."""
    return [int(v) for v in np.clip(np.round(np.asarray(weights) * 256.0), -512, 511)]


def ideal(bits, target, delay):
    """s of every step, the value the tentative detector would return."""
    t1, t2 = target
    values = {}
    for step in range(delay + 2, len(bits)):
        values[step] = (T0 * int(bits[step - delay]) + t1 * int(bits[step - delay - 1]) +
                        t2 * int(bits[step - delay - 2]))
    return values


def fixed_filter(z, coefs):
    """Equalizer output with fixed coefficients, by the chapter's filter."""
    track = model.Track(len(coefs))
    for index, value in enumerate(coefs):
        track.write(index, value & 0x3FF)
    out = []
    for step, sample in enumerate(z):
        track.push(step, int(sample), 0)
        out.append(track.filter()[0])
    return np.array(out)


def viterbi(y, target):
    """Bits (+1/-1) of the 4-state detector for the target (T0, T1, T2)."""
    states = [(a1, a2) for a1 in (-1, 1) for a2 in (-1, 1)]
    index = {state: number for number, state in enumerate(states)}
    source, dest, bit, value = [], [], [], []
    for number, (a1, a2) in enumerate(states):
        for a0 in (-1, 1):
            source.append(number)
            dest.append(index[(a0, a1)])
            bit.append(a0)
            value.append(target[0] * a0 + target[1] * a1 + target[2] * a2)
    source = np.array(source)
    dest = np.array(dest)
    value = np.array(value, dtype=float)
    branch_to = [np.flatnonzero(dest == state) for state in range(4)]
    metric = np.zeros(4)
    chosen = np.zeros((len(y), 4), dtype=np.int8)
    for step, sample in enumerate(y):
        candidate = metric[source] + (sample - value) ** 2
        new = np.empty(4)
        for state in range(4):
            pair = branch_to[state]
            best = pair[int(np.argmin(candidate[pair]))]
            chosen[step, state] = best
            new[state] = candidate[best]
        metric = new - new.min()
    state = int(np.argmin(metric))
    out = np.zeros(len(y), dtype=int)
    for step in range(len(y) - 1, -1, -1):
        branch = chosen[step, state]
        out[step] = bit[branch]
        state = source[branch]
    return out
