#!/usr/bin/env python3
"""Gain and phase delay of the model's Farrow interpolator over mu, against the
response table of the timing recovery chapter."""

import argparse
import math
import re
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rftmodel import itr  # noqa: E402

CHAPTER = ROOT / "doc" / "units" / "itr.rst"
SAMPLE_RATE = 1e9 / 12
RATES = (20, 35, 50, 65, 80)
AMPLITUDE = 400.0
MU_STEP = 64
PHASES = 16
LENGTH = 64

# The chapter states that the integer arithmetic on tones of amplitude 400
# agrees with its table within 0.001. Its delays are given to three places,
# so they get half a unit more.
GAIN_TOLERANCE = 0.001
DELAY_TOLERANCE = 0.0015


def chapter_rows(path=CHAPTER):
    """(name, f, gain min, gain max, phase delay error) of the response table."""
    text = path.read_text(encoding="utf-8").replace("\u2212", "-")
    number = r"(\d+\.\d+)"
    pattern = (rf"^((?:\d+ Mb/s tone)|(?:Band edge))\s+{number}\s+{number}\s+\u2013\s+{number}"
               rf"\s+{number}\s+{number}\s+")
    rows = []
    for match in re.finditer(pattern, text, re.MULTILINE):
        name = match.group(1)
        f, low, high, phase = (float(match.group(index)) for index in range(2, 6))
        rows.append((name, f, low, high, phase))
    return rows


def measure(f, seed=1):
    """Gain and phase delay error in samples of the integer interpolant at f,
    for each mu. Each mu is fitted over several tones of random phase, because
    at a rational f a single tone repeats its rounding pattern."""
    rng = np.random.default_rng(seed)
    positions = np.arange(LENGTH + itr.TAPS)
    gains, delays = [], []
    for m in range(0, 1 << 12, MU_STEP):
        seen, basis = [], []
        for phase in rng.uniform(0.0, 2.0 * np.pi, PHASES):
            x = [int(value) for value in np.round(AMPLITUDE * np.cos(2 * np.pi * f * positions + phase))]
            seen += [itr.farrow(x[k:k + itr.TAPS], m) for k in range(LENGTH)]

            # the strobe lies between taps x_0 and x_1, the third and fourth of the window
            angle = 2 * np.pi * f * (np.arange(LENGTH) + 2 + m / 4096) + phase
            basis.append(np.stack([np.cos(angle), -np.sin(angle)], axis=1))
        (real, imag), *_ = np.linalg.lstsq(np.vstack(basis), np.array(seen, dtype=float), rcond=None)
        gains.append(math.hypot(real, imag) / AMPLITUDE)
        delays.append(-math.atan2(imag, real) / (2 * np.pi * f))
    return np.array(gains), np.array(delays)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", help="test folder, where gain.txt is written")
    args = parser.parse_args()

    rows = chapter_rows()
    names = [row[0] for row in rows]
    wanted = [f"{rate} Mb/s tone" for rate in RATES] + ["Band edge"]
    problems = []
    if names != wanted:
        problems.append(f"response table of {CHAPTER.relative_to(ROOT)} has rows {names}, "
                        f"expected {wanted}")
    lines = ["where            f      gain min       gain max       phase delay error",
             "                        chapter model  chapter model  chapter model"]
    for name, f, low, high, phase in rows:
        if name.endswith("tone"):
            tone = int(name.split()[0]) * 1e6 / 4 / SAMPLE_RATE
            if abs(tone - f) > 0.0005:
                problems.append(f"{name}: the table has f = {f}, a quarter of the bit rate is {tone:.4f}")
        gains, delays = measure(f)
        worst_delay = float(np.abs(delays).max())
        lines.append(f"{name:16s} {f:.3f}  {low:.4f} {gains.min():.4f}  {high:.4f} {gains.max():.4f}  "
                     f"{phase:.3f}   {worst_delay:.4f}")
        if abs(gains.min() - low) > GAIN_TOLERANCE:
            problems.append(f"{name}: lowest gain {gains.min():.4f}, the chapter gives {low:.4f}")
        if abs(gains.max() - high) > GAIN_TOLERANCE:
            problems.append(f"{name}: highest gain {gains.max():.4f}, the chapter gives {high:.4f}")
        if abs(worst_delay - phase) > DELAY_TOLERANCE:
            problems.append(f"{name}: phase delay error {worst_delay:.4f}, the chapter gives {phase:.3f}")

    report = "\n".join(lines)
    print(report)
    if args.dir:
        Path(args.dir, "gain.txt").write_text(report + "\n")
    for problem in problems:
        print(f"GAIN MISMATCH: {problem}")
    if problems or not rows:
        print("GAIN FAILED")
        return 1
    print(f"GAIN PASSED: {len(rows)} frequencies, {len(range(0, 1 << 12, MU_STEP))} values of mu each")
    return 0


if __name__ == "__main__":
    sys.exit(main())
