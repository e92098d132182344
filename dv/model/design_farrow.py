"""Designs the six-tap Farrow interpolator of the timing recovery and writes
rtl/include/rft_itr_coef.vh. Prints the worst gain and delay errors."""

import argparse
import re
from pathlib import Path

import numpy as np
from scipy.optimize import linprog

ROOT = Path(__file__).resolve().parents[2]
INCLUDE = ROOT / "rtl" / "include" / "rft_itr_coef.vh"

PAIRS = 3
ORDERS = 4
BAND_EDGE = 0.3
COEF_FRAC = 12
V_FRAC = 3
MU_FRAC = 12
X_MIN, X_MAX = -512, 511
FS = 1e9 / 12
TONES = [("20 Mb/s tone", 20e6 / 4 / FS), ("35 Mb/s tone", 35e6 / 4 / FS),
         ("50 Mb/s tone", 50e6 / 4 / FS), ("65 Mb/s tone", 65e6 / 4 / FS),
         ("80 Mb/s tone", 80e6 / 4 / FS), ("band edge", BAND_EDGE)]

# tap n of the window x_-2..x_3 is pair p = n for n >= 1 and p = -n for n <= 0
TAPS = np.arange(-2, 4)


def impulse(coef, d, first=0):
    """Tap weights h[d, n] of the window for delays d = mu - 1/2, or of the
    Horner partial sum v_first + d v_first+1 + ... when first > 0."""
    d = np.atleast_1d(d)
    weights = np.zeros((len(d), len(TAPS)))
    for k in range(first, ORDERS):
        power = d ** (k - first)
        for p in range(PAIRS):
            high = 3 + p
            low = 2 - p
            weights[:, high] += coef[k, p] * power
            weights[:, low] += (coef[k, p] if k % 2 == 0 else -coef[k, p]) * power
    return weights


def minimax(grid_f=61, grid_mu=65, directions=24):
    """Coefficients that minimize the worst complex error over 0..BAND_EDGE and every mu."""
    f = np.linspace(0.0, BAND_EDGE, grid_f)
    mu = np.linspace(0.0, 1.0, grid_mu)
    ff, mm = [a.ravel() for a in np.meshgrid(f, mu, indexing="ij")]
    dd = mm - 0.5
    columns = []
    for k in range(ORDERS):
        for p in range(PAIRS):
            high = np.exp(2j * np.pi * ff * (1 + p - mm))
            low = np.exp(2j * np.pi * ff * (-p - mm))
            pair = high + low if k % 2 == 0 else high - low
            columns.append(dd ** k * pair)
    basis = np.array(columns).T
    unknowns = basis.shape[1]

    # |E| <= delta, as the projections of E on a set of directions
    rows, bounds = [], []
    for angle in np.linspace(0.0, 2 * np.pi, directions, endpoint=False):
        turn = np.exp(-1j * angle)
        rows.append(np.hstack([(basis * turn).real, -np.ones((len(ff), 1))]))
        bounds.append((1.0 * turn).real * np.ones(len(ff)))
    cost = np.zeros(unknowns + 1)
    cost[-1] = 1.0

    # unit gain at DC for every mu
    equal = np.zeros((2, unknowns + 1))
    equal[0, 0:PAIRS] = 2.0
    equal[1, 2 * PAIRS:3 * PAIRS] = 2.0
    result = linprog(cost, A_ub=np.vstack(rows), b_ub=np.concatenate(bounds),
                     A_eq=equal, b_eq=[1.0, 0.0], bounds=[(None, None)] * (unknowns + 1),
                     method="highs")
    if not result.success:
        raise SystemExit(f"design failed: {result.message}")
    return result.x[:unknowns].reshape(ORDERS, PAIRS)


def quantize(coef):
    """Integers in units of 2^-COEF_FRAC, with the DC gain kept exactly 1."""
    table = np.round(coef * (1 << COEF_FRAC)).astype(int)
    table[0, 0] = (1 << (COEF_FRAC - 1)) - table[0, 1:].sum()
    table[2, 0] = -table[2, 1:].sum()
    return table


def response(coef, f, mu):
    """Gain, phase delay and group delay of the interpolant at f for each mu."""
    weights = impulse(coef, mu - 0.5)
    step = 1e-6
    h0 = weights @ np.exp(2j * np.pi * f * TAPS)
    h1 = weights @ np.exp(2j * np.pi * (f + step) * TAPS)
    gain = np.abs(h0)
    phase = np.angle(h0 * np.exp(-2j * np.pi * f * mu)) / (2 * np.pi * f)
    group = np.angle(h1 / h0) / (2 * np.pi * step) - mu
    return gain, phase, group


def farrow(taps, m, table):
    """Bit-exact interpolant of taps (x_-2 .. x_3) at mu = m / 4096."""
    even = [taps[2 + p + 1] + taps[2 - p] for p in range(PAIRS)]
    odd = [taps[2 + p + 1] - taps[2 - p] for p in range(PAIRS)]
    shift = COEF_FRAC - V_FRAC
    v = []
    for k in range(ORDERS):
        pairs = even if k % 2 == 0 else odd
        total = sum(int(table[k][p]) * pairs[p] for p in range(PAIRS))
        v.append((total + (1 << (shift - 1))) >> shift)
    d = m - (1 << (MU_FRAC - 1))
    t2 = (v[2] * (1 << MU_FRAC) + d * v[3] + (1 << (MU_FRAC - 1))) >> MU_FRAC
    t1 = (v[1] * (1 << MU_FRAC) + d * t2 + (1 << (MU_FRAC - 1))) >> MU_FRAC
    y = (v[0] * (1 << MU_FRAC) + d * t1 + (1 << (MU_FRAC + V_FRAC - 1))) >> (MU_FRAC + V_FRAC)
    return max(X_MIN, min(X_MAX, y)), (v, t2, t1, y)


def ranges(table):
    """Largest magnitudes of v_k, t2, t1 and the unsaturated y over 10-bit taps."""
    pair_max = (X_MAX - X_MIN + 1)
    v = [sum(abs(int(table[k][p])) for p in range(PAIRS)) * pair_max >> (COEF_FRAC - V_FRAC)
         for k in range(ORDERS)]
    d = (np.arange(1 << MU_FRAC) - (1 << (MU_FRAC - 1))) / (1 << MU_FRAC)
    scaled = table / (1 << COEF_FRAC)
    worst = []
    for first in (2, 1, 0):
        weights = impulse(scaled, d, first)
        worst.append(np.abs(weights).sum(axis=1).max() * 512)
    t2 = worst[0] * (1 << V_FRAC)
    t1 = worst[1] * (1 << V_FRAC)
    y = worst[2]
    return v, int(np.ceil(t2)) + 2, int(np.ceil(t1)) + 2, int(np.ceil(y)) + 1


def bits(magnitude):
    """Width of a signed value that holds -magnitude to magnitude."""
    return int(magnitude).bit_length() + 1


def tone_check(table, f, amplitude=400.0):
    """Gain of the integer arithmetic on a tone, from a least-squares fit over mu."""
    rng = np.random.default_rng(1)
    worst = 0.0
    for m in range(0, 4096, 64):
        phases = rng.uniform(0, 2 * np.pi, 64)
        t = TAPS[None, :] + phases[:, None] / (2 * np.pi * f)
        taps = np.round(amplitude * np.cos(2 * np.pi * f * t)).astype(int)
        got = np.array([farrow(list(row), m, table)[0] for row in taps])
        ideal = amplitude * np.cos(phases + 2 * np.pi * f * m / 4096)
        quad = amplitude * np.sin(phases + 2 * np.pi * f * m / 4096)
        fit, *_ = np.linalg.lstsq(np.vstack([ideal, quad]).T, got, rcond=None)
        worst = max(worst, abs(np.hypot(*fit) - 1.0))
    return worst


def include_table():
    """The table of the committed include, as rows k and columns p."""
    table = np.zeros((ORDERS, PAIRS), dtype=int)
    found = re.findall(r"ITR_C(\d)_(\d) = (-?)\d+'sd(\d+);", INCLUDE.read_text())
    if len(found) != ORDERS * PAIRS:
        raise SystemExit(f"{INCLUDE.relative_to(ROOT)}: expected {ORDERS * PAIRS} coefficients")
    for k, p, sign, value in found:
        table[int(k), int(p)] = -int(value) if sign else int(value)
    return table


def write_include(table):
    lines = [
        "// Farrow coefficients of the timing recovery, written by",
        "// dv/model/design_farrow.py. Do not edit.",
        "",
        f"localparam integer ITR_COEF_W = {bits(np.abs(table).max())};",
        f"localparam integer ITR_COEF_FRAC = {COEF_FRAC};",
        "",
    ]
    for k in range(ORDERS):
        lines.append(f"// order {k}")
        for p in range(PAIRS):
            value = int(table[k][p])
            sign = "-" if value < 0 else ""
            lines.append(f"localparam signed [ITR_COEF_W-1:0] ITR_C{k}_{p} = "
                         f"{sign}{bits(np.abs(table).max())}'sd{abs(value)};")
        if k < ORDERS - 1:
            lines.append("")
    INCLUDE.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true",
                        help="compare the include with the design instead of writing it")
    args = parser.parse_args()

    table = quantize(minimax())
    scaled = table / (1 << COEF_FRAC)

    print("coefficients in units of 2^-12 (row k, column pair p)")
    for k in range(ORDERS):
        print(f"  c{k}: " + " ".join(f"{int(c):6d}" for c in table[k]))

    mu = np.arange(0, 4096, 16) / 4096
    print("worst over mu of the quantized table")
    print("  where              f       gain min  gain max  phase delay  group delay")
    for name, f in TONES:
        gain, phase, group = response(scaled, f, mu)
        print(f"  {name:16s} {f:6.4f}   {gain.min():.4f}    {gain.max():.4f}    "
              f"{np.abs(phase).max():.4f}       {np.abs(group).max():.4f}")
    band = np.linspace(0.005, BAND_EDGE, 60)
    worst_gain = max(np.abs(response(scaled, f, mu)[0] - 1).max() for f in band)
    worst_group = max(np.abs(response(scaled, f, mu)[2]).max() for f in band)
    print(f"  0 to {BAND_EDGE}: gain error {worst_gain:.4f}, group delay error "
          f"{worst_group:.4f} samples")
    print("integer arithmetic, worst gain error on a tone of amplitude 400")
    for name, f in TONES:
        print(f"  {name:16s} {tone_check(table, f):.4f}")

    v, t2, t1, y = ranges(table)
    print("largest magnitudes: " + ", ".join(f"v{k} {v[k]} ({bits(v[k])} bits)" for k in range(4))
          + f", t2 {t2} ({bits(t2)} bits), t1 {t1} ({bits(t1)} bits), y {y} ({bits(y)} bits)")

    if args.check:
        before = INCLUDE.read_text()
        write_include(table)
        if INCLUDE.read_text() != before:
            INCLUDE.write_text(before)
            raise SystemExit(f"{INCLUDE.relative_to(ROOT)} differs from the design")
        print(f"{INCLUDE.relative_to(ROOT)} matches the design")
    else:
        write_include(table)
        print(f"wrote {INCLUDE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
