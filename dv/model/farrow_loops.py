"""Effect of the interpolator's response on the preamble loops and the
tracking slope, for the table of rft_itr_coef.vh and the cubic Lagrange
interpolator, on the channel of the acquisition tests (steps through a
Lorentzian of PW50 1.6 bits) and, for the sample magnitude, on the channel
of the top-level lock tests (Lorentzian pulses 0.5 bit plus 2 samples wide)."""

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


CHANNEL = {"width": PW50, "steps": True}


def tone(t):
    """The 1100 preamble in bits t, through the channel: steps through a
    Lorentzian (acquisition tests) or Lorentzian pulses (lock tests)."""
    k = np.arange(1, 40, 2)
    weight = np.exp(-np.pi * CHANNEL["width"] * k / 4)
    if CHANNEL["steps"]:
        terms = weight / k * np.sin(np.pi * np.outer(t, k) / 2)
        return terms.sum(axis=1) * k[0] / weight[0]
    # pulses of alternating sign at the transitions, t = 0, 2, 4, ...
    terms = weight * np.cos(np.pi * np.outer(t, k) / 2)
    return terms.sum(axis=1) / weight[0]


def sinc_weights(mu):
    """A 32-tap Kaiser-windowed sinc, close to an ideal interpolator."""
    mu = np.atleast_1d(mu)
    offsets = SINC_TAPS[None, :] - mu[:, None]
    return np.sinc(offsets) * np.kaiser(len(SINC_TAPS), 6.0)[None, :]


SINC_TAPS = np.arange(-15, 17)


def interpolants(weights, period, phase, t):
    """Interpolants at bit times t from samples at (n + phase) / period bits."""
    taps = SINC_TAPS if weights is sinc_weights else TAPS
    position = t * period - phase
    base = np.floor(position).astype(int)
    times = (base[:, None] + taps[None, :] + phase) / period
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


def magnitude_ripple(weights, period):
    """Half the peak-to-peak change over the sample phase of the mean sample
    magnitude of one preamble period at the 45-degree points, relative."""
    t = np.arange(4) + 0.5
    means = [np.abs(interpolants(weights, period, phase, t)).mean()
             for phase in np.linspace(0, 1, 64, endpoint=False)]
    return (max(means) - min(means)) / (max(means) + min(means))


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
          "DD slope S      ripple  ripple, lock channel")
    for rate in (20e6, 50e6, 80e6):
        period = SAMPLE_RATE / rate
        for name, weights in (("table", farrow_weights), ("Lagrange", lagrange_weights)):
            CHANNEL.update(width=PW50, steps=True)
            ratio, slope, wobble = preamble(weights, period, np.random.default_rng(5))
            low, high = tracking_slope(weights, period)
            ripple = magnitude_ripple(weights, period)
            CHANNEL.update(width=0.5 + 2.0 / period, steps=False)
            lock_ripple = magnitude_ripple(weights, period)
            print(f"{rate / 1e6:.0f} Mb/s  {name:12s}  {ratio[0]:.3f} to {ratio[1]:.3f}   "
                  f"{slope[0]:.3f} to {slope[1]:.3f}   {wobble[0]:+.4f} to {wobble[1]:+.4f} bit   "
                  f"{low:.0f} to {high:.0f}  {100 * ripple:.1f}%    {100 * lock_ripple:.1f}%")
        CHANNEL.update(width=PW50, steps=True)
        ripple = magnitude_ripple(sinc_weights, period)
        CHANNEL.update(width=0.5 + 2.0 / period, steps=False)
        lock_ripple = magnitude_ripple(sinc_weights, period)
        print(f"{rate / 1e6:.0f} Mb/s  32-tap sinc   ripple {100 * ripple:.1f}%, "
              f"on the lock channel {100 * lock_ripple:.1f}%")


if __name__ == "__main__":
    main()
