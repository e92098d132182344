"""PRE of eq_converge: LMS from a least-squares design for the wrong PW50 on a Lorentzian channel.

The expected stream comes from the chapter model, which the testbench checks
bit for bit. This script also measures, on that stream, the bits the loop
needs to reach the mean squared error of the right design, and the error
rate of a 4-state detector after that point, and exits 1 if either misses
the figures of the equalizer chapter.
"""

import sys
from pathlib import Path

import numpy as np

import eq_channel as channel
import eq_model as model
from eq_stim import SLOTS, RESET_CYCLES, Scenario, arguments, write_case

TAPS = 10
DELAY = 4
PW50_RIGHT = 2.4
PW50_WRONG = 1.4
AMPLITUDE = 130.0
NOISE = 9.0
STEP = 2
FRAMES = 16000
LMS_START = 100
WINDOW = 200
MSE_MARGIN = 1.05
CONVERGE_BITS = 1000
RATE_MARGIN = 1.3
MU = 2.0 ** -(17 + STEP)


def main():
    args = arguments()
    rng = np.random.default_rng(args.seed)
    scenario = Scenario(FRAMES, TAPS, rng)
    tracks = []
    for slot in range(SLOTS):
        bits = rng.integers(0, 2, FRAMES - 1) * 2 - 1
        samples = channel.readback(bits, PW50_RIGHT, AMPLITUDE, NOISE, rng)
        z = channel.to_interpolants(samples)
        design_rng = np.random.default_rng(1000 + slot)
        right, target = channel.design(
            channel.readback(bits, PW50_RIGHT, AMPLITUDE, 0.5, design_rng), bits, TAPS, DELAY)
        wrong, _ = channel.design(
            channel.readback(bits, PW50_WRONG, AMPLITUDE, 0.5, design_rng), bits, TAPS, DELAY)
        # The gain loop owns the amplitude, so the detuned start has the main tap of the right one.
        main = TAPS // 2
        wrong = wrong * right[main] / wrong[main]
        target = [int(round(v)) for v in target]
        tracks.append((bits, z, channel.quantize(right), channel.quantize(wrong), target))

        for frame in range(1, FRAMES):
            scenario.words[slot][frame] = (1, int(z[frame - 1]) & 0x3FF, 0)
        scenario.set_ctrl(slot, 1, model.CTRL_ENABLE)
        scenario.set_eq_cfg(slot, LMS_START, model.EQ_LMS_EN | (STEP << model.EQ_STEP_LSB))
        scenario.tdet_first[slot] = LMS_START
        scenario.ideal[slot] = channel.ideal(bits, target, DELAY)
        for index, value in enumerate(channel.quantize(wrong)):
            scenario.access(RESET_CYCLES + 8 + 6 * (slot * TAPS + index), 1, slot, index,
                            value & 0x3FF)

    stats, eq = write_case(scenario, args.dir, require=("updates", "writes"))
    if stats["writes"] != SLOTS * TAPS:
        raise RuntimeError("coefficient writes missing")

    # measure on the model stream, which the testbench compares with the RTL
    first = LMS_START - 1
    lines = []
    converge = []
    modes = []
    lms_errors = 0
    right_errors = 0
    for slot, (bits, z, right, wrong, target) in enumerate(tracks):
        steps = len(bits)
        y_lms = np.array([eq.y_of(slot, step) for step in range(steps)])
        y_right = channel.fixed_filter(z, right)
        s = np.array([scenario.ideal[slot].get(step, 0) for step in range(steps)])
        err_lms = (y_lms - s).astype(float) ** 2
        err_right = (y_right - s).astype(float) ** 2
        reached = None
        for begin in range(first, steps - WINDOW, WINDOW // 4):
            window = slice(begin, begin + WINDOW)
            if err_lms[window].mean() <= MSE_MARGIN * err_right[window].mean():
                reached = begin + WINDOW - first
                break
        converge.append(reached)
        modes.append(slowest_modes(z[first:], MU))
        full = [T0_and(target)]
        decided_lms = channel.viterbi(y_lms.astype(float), full[0])
        decided_right = channel.viterbi(y_right.astype(float), full[0])
        count = slice(first + CONVERGE_BITS, steps - 50)
        truth = np.roll(bits, DELAY)
        lms_errors += int((decided_lms[count] != truth[count]).sum())
        right_errors += int((decided_right[count] != truth[count]).sum())
        lines.append(f"track {slot}: right {right}, detuned start {wrong}, target {full[0]}, "
                     f"mse right {err_right[first:].mean():.1f}, detuned start mse "
                     f"{err_lms[first:first + 200].mean():.1f}, reached after {reached} bits")
    counted = SLOTS * (FRAMES - 1 - 50 - first - CONVERGE_BITS)
    lines.append(f"bits to the right design's mse (x{MSE_MARGIN}, {WINDOW}-bit windows): {converge}")
    lines.append("time constants 1/(mu*lambda) of the adapted modes, fastest and slowest: " +
                 ", ".join(f"{fast:.0f} and {slow:.0f}" for fast, slow in modes))
    lines.append(f"errors after {CONVERGE_BITS} bits over {counted} bits: lms {lms_errors}, "
                 f"right design {right_errors}")
    report = "\n".join(lines) + "\n"
    (Path(args.dir) / "converge.txt").write_text(report)
    print(report, end="")
    if any(bits is None or bits > CONVERGE_BITS for bits in converge):
        print(f"FAIL: a track did not converge within {CONVERGE_BITS} bits")
        sys.exit(1)
    if right_errors == 0 or lms_errors > RATE_MARGIN * right_errors:
        print(f"FAIL: error rate after convergence is not within {RATE_MARGIN} of the right design")
        sys.exit(1)


def slowest_modes(z, mu):
    """Fastest and slowest LMS time constants in steps, over the taps that adapt."""
    x = z / 2.0
    main = TAPS // 2
    rows = np.array([x[k - TAPS + 1:k + 1][::-1] for k in range(TAPS, len(x))])
    basis = []
    for tap in range(TAPS):
        if tap in (main - 1, main, main + 1):
            continue
        vector = np.zeros(TAPS)
        vector[tap] = 1.0
        basis.append(vector)
    pair = np.zeros(TAPS)
    pair[main - 1] = pair[main + 1] = 1.0 / np.sqrt(2.0)
    basis.append(pair)
    basis = np.array(basis).T
    reduced = basis.T @ (rows.T @ rows / len(rows)) @ basis
    values = np.linalg.eigvalsh(reduced)
    return 1.0 / (mu * values.max()), 1.0 / (mu * values.min())


def T0_and(target):
    return [channel.T0, target[0], target[1]]


if __name__ == "__main__":
    main()
