#!/usr/bin/env python3
"""Integer solve of doc/units/stat.rst against a float solve of the same
pending moments, over random contexts, and the reciprocal over every D."""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from stat_model import float_solve, int_solve, reciprocal  # noqa: E402

RECIP_BOUND = 2.0**-13
SMALL_GAIN = 32


def reciprocal_error():
    worst = 0.0
    for top in range(1 << 14, 1 << 15):
        for low in (0, (1 << 10) - 1):
            det = (top << 10) + low
            exact = 2.0 ** (14 + det.bit_length()) / det
            worst = max(worst, abs(reciprocal(det) / exact - 1))
    return worst


def context(rng):
    """Pending moments of a context whose r_k is predicted from r_k-1 and r_k-2."""
    while True:
        sigma1 = math.exp(rng.uniform(math.log(0.3), math.log(60)))
        sigma2 = sigma1 * math.exp(rng.uniform(-1.5, 1.5))
        rho = rng.uniform(-0.99, 0.99)
        p1, p2 = rng.uniform(-2, 2), rng.uniform(-2, 2)
        c11, c22, c12 = sigma1**2, sigma2**2, rho * sigma1 * sigma2
        predicted = p1 * p1 * c11 + 2 * p1 * p2 * c12 + p2 * p2 * c22
        gain = math.exp(rng.uniform(0, math.log(2000)))
        noise = predicted / (gain - 1) if gain > 1 else 1.0
        if noise < 0.05:
            continue
        cov = {"00": predicted + noise, "01": p1 * c11 + p2 * c12, "02": p1 * c12 + p2 * c22,
               "11": c11, "12": c12, "22": c22}
        mean = [0.0] * 3 if rng.random() < 0.5 else [rng.uniform(-20, 20) for _ in range(3)]
        second = [cov[key] + mean[int(key[0])] * mean[int(key[1])] for key in ("00", "01", "02", "11", "12", "22")]
        if max(abs(value) for value in second) > 16000:
            continue
        return [math.floor(value * 256) for value in mean + second]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--contexts", type=int, default=100000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    failures = []

    recip_worst = reciprocal_error()
    print(f"reciprocal: worst relative error 2^{math.log2(recip_worst):.2f} over every D")
    if recip_worst > RECIP_BOUND:
        failures.append("reciprocal")

    octaves = {}
    for _ in range(args.contexts):
        fields = context(rng)
        solved = float_solve(fields, (40, 20, 5), 9)
        done = int_solve(fields, (40, 20, 5), 9)
        if solved["singular"] or done["singular"]:
            continue
        # the tests' borders and small-variance rule
        if abs(solved["margin"]) < 3 or solved["rho2"] >= 0.97 or solved["weight"] > 64:
            continue
        gain = max(1.0, solved["gain"])
        _, _, add, weight, _, _ = done["values"]
        add_error = abs(add - min(255.0, solved["ADD"]))
        weight_error = abs((weight & 15) / 2 ** (weight >> 4) / min(15.0, solved["weight"]) - 1)
        row = octaves.setdefault(min(int(math.log2(gain)), 11), [0, 0.0, 0.0])
        row[0] += 1
        row[1] = max(row[1], add_error)
        row[2] = max(row[2], weight_error)
        if add_error > 1 + gain / 16 or (gain < SMALL_GAIN and add_error > 1):
            failures.append(f"ADD {add} for {solved['ADD']:.2f} at gain {gain:.1f}")
        if weight_error > 1 / 8 + gain / 256:
            failures.append(f"weight error {weight_error:.3f} at gain {gain:.1f}")
    print("gain from   contexts  worst ADD error  worst weight error")
    for octave, (count, add_error, weight_error) in sorted(octaves.items()):
        print(f"{2**octave:9d}  {count:9d}  {add_error:15.2f}  {weight_error:18.3f}")
    for failure in failures[:12]:
        print("  OUTSIDE " + failure)
    print("solve_sweep: " + ("FAILED" if failures else "every context within the chapter's bounds"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
