"""Floating-point baud-rate recording channel for error-rate sweeps."""

import numpy as np


def lorentzian(t, pw50):
    return 1.0 / (1.0 + (2.0 * t / pw50) ** 2)


def read_back(bits, pw50, jitter, noise, rng, span=16):
    """Baud-spaced read-back of NRZ bits through a Lorentzian head.

    Every transition gives a pulse of width pw50 bit periods and height +-1,
    placed with a Gaussian position error of jitter bit periods (media
    noise), and white noise of standard deviation noise is added.
    """
    x = 2.0 * np.asarray(bits, dtype=float) - 1.0
    steps = np.diff(np.concatenate([[x[0]], x])) / 2.0
    edges = np.nonzero(steps)[0]
    positions = edges + jitter * rng.standard_normal(len(edges))
    signal = np.zeros(len(bits))
    offsets = np.arange(-span, span + 1)
    for edge, position, height in zip(edges, positions, steps[edges]):
        samples = edge + offsets
        samples = samples[(samples >= 0) & (samples < len(bits))]
        signal[samples] += height * lorentzian(samples - position, pw50)
    return signal + noise * rng.standard_normal(len(bits))


def design_equalizer(samples, bits, target, taps=10, delay=None):
    """Least-squares FIR that shapes samples to the target's ideal sequence."""
    from .floatdet import ideal_sequence

    delay = taps // 2 if delay is None else delay
    wanted = ideal_sequence(bits, target)
    rows = len(samples) - taps
    matrix = np.stack([samples[index:index + rows] for index in range(taps)][::-1], axis=1)
    goal = wanted[taps - 1 - delay:taps - 1 - delay + rows]
    coefs, *_ = np.linalg.lstsq(matrix, goal, rcond=None)
    return coefs, delay


def equalize(samples, coefs, delay):
    """Apply the FIR and realign so that y[k] belongs to bit k."""
    filtered = np.convolve(samples, coefs)[:len(samples)]
    y = np.zeros(len(samples))
    y[:len(samples) - delay] = filtered[delay:]
    return y
