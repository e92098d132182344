#!/usr/bin/env python3
"""Lock of the gain and timing loops on the preamble, from the model's loop
trace of a test, after the test's streams matched the model bit for bit.

A track is locked at bit k of its preamble when the 16 interpolants ending
at bit k, and every later window up to the preamble end, have a mean timing
error within 0.05 bit of the cell centre, a loop period within 0.1% of the
true bit period, and a mean sample magnitude within 5% of PRE_AMP (the lock
rule of the timing recovery chapter).
"""

import argparse
import json
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from rftmodel import dumps, regmap  # noqa: E402
from rftmodel.fixed import field  # noqa: E402
from rftmodel.lane import RegisterTiming, run_lane_epochs  # noqa: E402

WINDOW = 16
PHASE_LIMIT = 0.05
FREQUENCY_LIMIT = 0.001
GAIN_LIMIT = 0.05
LOCK_TARGET = 150
PRE_AMP_LSB, PRE_AMP_W = 24, 8


class TruthError(Exception):
    pass


def read_truth(path):
    """truth_t<G>.txt: '# run_frame preamble_len', then '<bit> <cell start>'."""
    if not os.path.exists(path):
        raise TruthError(f"{os.path.basename(path)}: missing")
    with open(path, encoding="ascii") as handle:
        header = handle.readline().split()
        if len(header) != 3 or header[0] != "#":
            raise TruthError(f"{os.path.basename(path)}:1: expected '# run_frame preamble_len'")
        run_frame, preamble = int(header[1]), int(header[2])
        starts = []
        for number, line in enumerate(handle, 2):
            parts = line.split()
            if len(parts) != 2 or int(parts[0]) != len(starts):
                raise TruthError(f"{os.path.basename(path)}:{number}: expected '<bit> <start>' "
                                 f"for bit {len(starts)}")
            starts.append(float(parts[1]))
    return run_frame, preamble, np.array(starts)


def track_lock(strobes, run_frame, preamble, starts, pre_amp):
    """Lock bit of one track, or None, and the per-window errors at the end.

    strobes are (cycle, strobe time in 2^-12 samples, T_f, interpolant)."""
    periods = np.diff(starts)
    per_bit = {}
    for _, strobe, period, value in strobes:
        time = run_frame + strobe / 4096.0
        centres = starts[:-1] + 0.5 * periods
        k = int(np.argmin(np.abs(centres - time)))
        if k >= preamble:
            continue
        per_bit[k] = ((time - centres[k]) / periods[k],
                      period / 2.0 ** 21 / periods[k] - 1.0,
                      abs(value) / pre_amp - 1.0)
    bits = sorted(per_bit)
    good = []
    worst = None
    for index in range(WINDOW - 1, len(bits)):
        window = [per_bit[bit] for bit in bits[index - WINDOW + 1:index + 1]]
        phase = float(np.mean([item[0] for item in window]))
        frequency = abs(window[-1][1])
        gain = float(np.mean([item[2] for item in window]))
        good.append((bits[index], abs(phase) <= PHASE_LIMIT and frequency <= FREQUENCY_LIMIT
                     and abs(gain) <= GAIN_LIMIT))
        worst = (phase, frequency, gain)
    lock = None
    for bit, ok in good:
        if not ok:
            lock = None
        elif lock is None:
            lock = bit
    if not bits or bits[-1] < preamble - 2:
        return None, worst, len(bits)
    return lock, worst, len(bits)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="test folder with the dumps")
    args = parser.parse_args()

    # the loop trace stands for the design only where the streams match
    check = subprocess.run([sys.executable, os.path.join(os.path.dirname(
        os.path.abspath(__file__)), "check_streams.py"), "--dir", args.dir],
        capture_output=True, text=True, check=False)
    print(check.stdout.strip().splitlines()[-1] if check.stdout.strip() else "no output")
    if check.returncode != 0:
        print(check.stdout)
        print("LOCK FAILED: the streams differ from the model, so no lock is measured")
        return 1

    (lanes, tracks_per_lane, fir_taps), writes = dumps.read_regs(
        os.path.join(args.dir, "regs.txt"))
    resets = dumps.read_resets(os.path.join(args.dir, "resets.txt"))
    results = {}
    problems = []
    for lane in range(lanes):
        truths = {}
        for slot in range(tracks_per_lane):
            path = os.path.join(args.dir, f"truth_t{lane * tracks_per_lane + slot}.txt")
            if os.path.exists(path):
                truths[slot] = path
        if not truths:
            continue
        adc = dumps.read_adc(os.path.join(args.dir, f"adc_l{lane}.txt"))
        stretches = run_lane_epochs(adc, writes, (lanes, tracks_per_lane, fir_taps), lane,
                                    resets, RegisterTiming())
        streams = stretches[-1]
        for slot, path in truths.items():
            gtrack = lane * tracks_per_lane + slot
            try:
                run_frame, preamble, starts = read_truth(path)
            except TruthError as error:
                problems.append(str(error))
                continue
            pre_cfg = streams.loops.image(slot).value(regmap.PRE_CFG, adc[-1][0])
            pre_amp = field(pre_cfg, PRE_AMP_LSB, PRE_AMP_W)
            if pre_amp == 0:
                problems.append(f"track {gtrack}: PRE_AMP is zero, the gain rule has no reference")
                continue
            lock, worst, count = track_lock(streams.loops.traces[slot].strobes, run_frame,
                                            preamble, starts, pre_amp)
            results[gtrack] = lock
            text = "never" if lock is None else f"bit {lock}"
            print(f"track {gtrack}: lock at {text} of a {preamble}-bit preamble "
                  f"({count} preamble interpolants); at the end phase {worst[0]:+.3f} bit, "
                  f"period {worst[1] * 100:.3f}%, gain {worst[2] * 100:+.1f}%"
                  if worst else f"track {gtrack}: no preamble interpolant")
    if not results:
        problems.append("no truth file, nothing was measured")
    with open(os.path.join(args.dir, "lock.json"), "w", encoding="ascii") as handle:
        json.dump({str(track): lock for track, lock in results.items()}, handle)
    for problem in problems:
        print(f"LOCK FAILED: {problem}")
    late = {track: lock for track, lock in results.items()
            if lock is None or lock > LOCK_TARGET}
    if late:
        print(f"LOCK FAILED: tracks {sorted(late)} lock after bit {LOCK_TARGET} or never")
    if problems or late:
        return 1
    print(f"LOCK PASSED: worst lock at bit {max(results.values())}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
