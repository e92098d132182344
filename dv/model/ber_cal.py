#!/usr/bin/env python3
"""Plant setting of make ber: the jitter at which the floating-point model of
the learned data-dependent detector reads the goal rate."""

import argparse
import glob
import json
import math
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ber  # noqa: E402
from rftmodel import dumps  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SETTING_NAME = "ber_setting.txt"


def model_rate(testdir, train_bits, settle):
    """Pooled rate of the learned float detector over every written track."""
    replay = ber.load_replay(testdir)
    names = glob.glob(os.path.join(testdir, "written_t*.txt"))
    errors = bits = 0
    for name in names:
        gtrack = int(re.search(r"written_t(\d+)\.txt$", name).group(1))
        lane, slot = divmod(gtrack, replay.tracks_per_lane)
        result = ber.measure_track(testdir, replay, lane, slot, gtrack, train_bits, settle)
        errors += result["model"]
        bits += result["bits"]
    if len(names) < ber.TRACKS_NEEDED or bits == 0:
        raise ValueError(f"{len(names)} tracks and {bits} bits measured")
    return errors / bits, errors, bits


def probe(args, jitter):
    testdir = os.path.join(args.out, args.test)
    os.makedirs(testdir, exist_ok=True)
    with open(os.path.join(testdir, SETTING_NAME), "w", encoding="ascii") as handle:
        handle.write(f"{jitter:.4f}\n")
    subprocess.run([sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--out", args.out,
                    "--jobs", "1", "--timeout", str(args.timeout), args.test],
                   cwd=ROOT, check=False)
    with open(os.path.join(testdir, "result.json"), encoding="ascii") as handle:
        status = json.load(handle)["status"]
    if status != "pass":
        raise RuntimeError(f"{args.test} at jitter {jitter:.4f} did not pass ({status})")
    return model_rate(testdir, args.train_bits, args.settle)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder of the test folders")
    parser.add_argument("--setting", required=True, help="file that receives the setting")
    parser.add_argument("--test", default="ber_cal_l1")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--goal", type=float, default=ber.GOAL_BER)
    parser.add_argument("--band", type=float, default=0.15,
                        help="relative distance from the goal that ends the search")
    parser.add_argument("--start", type=float, nargs=2, default=(0.12, 0.13),
                        help="first two jitters, bits rms")
    parser.add_argument("--limits", type=float, nargs=2, default=(0.02, 0.20))
    parser.add_argument("--probes", type=int, default=7)
    parser.add_argument("--train-bits", type=int, default=20000)
    parser.add_argument("--settle", type=int, default=64)
    args = parser.parse_args()

    # secant steps on the log of the rate, kept inside the limits and inside
    # any bracket found so far
    log_goal = math.log(args.goal)
    seen = []
    low, high = args.limits
    jitter = args.start[0]
    found = None
    for index in range(args.probes):
        try:
            rate, errors, bits = probe(args, jitter)
        except (RuntimeError, ValueError, OSError, dumps.DumpError) as error:
            print(f"BER-CAL FAILED: {error}")
            return 1
        print(f"ber-cal: jitter {jitter:.4f} gives {rate:.3e} ({errors} errors in {bits} bits)",
              flush=True)
        seen.append((jitter, rate))
        if abs(rate / args.goal - 1.0) <= args.band:
            found = (jitter, rate)
            break
        if rate > args.goal:
            high = min(high, jitter)
        else:
            low = max(low, jitter)
        if len(seen) == 1:
            following = args.start[1]
        else:
            (j0, r0), (j1, r1) = seen[-2], seen[-1]
            slope = (math.log(max(r1, 1e-9)) - math.log(max(r0, 1e-9))) / (j1 - j0)
            following = j1 + (log_goal - math.log(max(r1, 1e-9))) / slope if slope > 0 else None
        if following is None or not low < following < high:
            following = 0.5 * (low + high)
        jitter = round(following, 4)

    if found is None:
        print(f"BER-CAL FAILED: no jitter within {args.band:.0%} of {args.goal:.0e} in "
              f"{args.probes} probes: " + ", ".join(f"{j:.4f} -> {r:.3e}" for j, r in seen))
        return 1
    with open(args.setting, "w", encoding="ascii") as handle:
        handle.write(f"{found[0]:.4f}\n")
        handle.write(f"# jitter and width noise in bits rms; the model read {found[1]:.3e}\n")
    print(f"ber-cal: setting {found[0]:.4f} (model {found[1]:.3e}) written to "
          f"{os.path.basename(args.setting)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
