"""Effect of the interpolator's response on the preamble loops and the
tracking slope, for the table of rft_itr_coef.vh and the cubic Lagrange
interpolator, on the Lorentzian channel of the acquisition tests."""

import numpy as np
from scipy.optimize import brentq

import design_farrow

SAMPLE_RATE = 1e9 / 12
PW50 = 1.6
TARGET = np.array([40.0, 1.0, -34.0])
TAPS = np.arange(-2, 4)


def farrow_weights(mu):
    table = design_farrow.include_table() / (1 << design_farrow.COEF_FRAC)
    return design_farrow.impulse(table, np.atleast_1d(mu) - 0.5)


def lagrange_weights(mu):
    """Cubic Lagrange over x_-1 .. x_2, placed in the six-tap window."""
    mu = np.atleast_1d(mu)
    weights = np.zeros((len(mu), len(TAPS)))
    nodes = [-1, 0, 1, 2]
    for n in nodes:
        weights[:, n + 2] = np.prod([(mu - q) / (n - q) for q in nodes if q != n], axis=0)
    return weights


def tone(t):
    """The 1100 preamble in bits t: a square wave through the step response of the tests."""
    k = np.arange(1, 40, 2)
    terms = np.exp(-np.pi * PW50 * k / 4) / k * np.sin(np.pi * np.outer(t, k) / 2)
    return 4 / np.pi * terms.sum(axis=1)


def interpolants(weights, period, phase, t):
    """Interpolants at bit times t from samples at (n + phase) / period bits."""
    position = t * period - phase
    base = np.floor(position).astype(int)
    times = (base[:, None] + TAPS[None, :] + phase) / period
    samples = tone(times.ravel()).reshape(times.shape)
    return (weights(position - base) * samples).sum(axis=1)


def da_error(weights, period, phase, t, tau):
    pattern = np.where(np.floor(t) % 4 < 2, 1.0, -1.0)
    x = interpolants(weights, period, phase, t + tau)
    return (pattern[:-1] * x[1:] - pattern[1:] * x[:-1]).mean()


def preamble(weights, period, rng, trials=200):
    """Zero-gain start ratio, data-aided slope / (pi a) and the 16-bit mean of the
    data-aided loop's equilibrium timing, each as (min, max)."""
    ratio, slope, wobble = [], [], []
    blocks = np.arange(16) + 0.5
    for _ in range(trials):
        phase, offset = rng.uniform(size=2)
        x = interpolants(weights, period, phase, blocks + offset)
        measured = np.hypot(x[0::4].sum() - x[2::4].sum(), x[1::4].sum() - x[3::4].sum())
        later = np.arange(16, 80) + 0.5
        magnitude = np.abs(interpolants(weights, period, phase, later)).mean()
        ratio.append(magnitude * 8 * np.sqrt(2) / measured)
        step = 0.02
        rise = da_error(weights, period, phase, later, step) - da_error(weights, period, phase,
                                                                          later, -step)
        slope.append(-rise / (2 * step) / (np.pi * magnitude))
    for phase in np.linspace(0, 1, 12, endpoint=False):
        zeros = [brentq(lambda tau, s=s: da_error(weights, period, phase,
                                                  np.arange(s - 1, s + 4) + 0.5, tau), -0.4, 0.4)
                 for s in range(0, 100, 4)]
        wobble.extend(np.convolve(zeros, np.ones(4) / 4, mode="valid"))
    return [(min(v), max(v)) for v in (ratio, slope, wobble)]


def tracking_slope(weights, period):
    """Decision-directed slope S over mu for ideally equalized random bits."""
    f = np.linspace(-0.5, 0.5, 4001)[1:-1]
    target = (TARGET[None, :] * np.exp(-2j * np.pi * np.outer(f, np.arange(3)))).sum(axis=1)
    values = []
    for mu in np.linspace(0, 1, 16, endpoint=False):
        shift = np.exp(2j * np.pi * np.outer(f / period, TAPS - mu))
        response = (weights(mu)[0][None, :] * shift).sum(axis=1)

        def derivative(n):
            integrand = 2j * np.pi * f * target * response * np.exp(2j * np.pi * f * n)
            return np.real(np.trapezoid(integrand, f))

        values.append(sum(TARGET[i] * (derivative(i + 1) - derivative(i - 1)) for i in range(3)))
    return min(values), max(values)


def main():
    print("rate     interpolator  zero-gain ratio  DA slope/(pi a)  DA timing, 16-bit mean  "
          "DD slope S")
    for rate in (20e6, 50e6, 80e6):
        period = SAMPLE_RATE / rate
        for name, weights in (("table", farrow_weights), ("Lagrange", lagrange_weights)):
            ratio, slope, wobble = preamble(weights, period, np.random.default_rng(5))
            low, high = tracking_slope(weights, period)
            print(f"{rate / 1e6:.0f} Mb/s  {name:12s}  {ratio[0]:.3f} to {ratio[1]:.3f}   "
                  f"{slope[0]:.3f} to {slope[1]:.3f}   {wobble[0]:+.4f} to {wobble[1]:+.4f} bit   "
                  f"{low:.0f} to {high:.0f}")


if __name__ == "__main__":
    main()
