#!/usr/bin/env python3
"""Case writer of the tentative detector testbench, with a model of its chapter."""

import argparse
from pathlib import Path

import numpy as np

SLOTS = 4
DELAY = 8
LATENCY = 4
WINDOW = DELAY + 3
PM_MOD = 1 << 17
MAG_MAX = 127
FLAG_ERASE, FLAG_FREEZE, FLAG_SLIP, FLAG_PRE = 1, 2, 4, 8
RESET_CYCLES = 6


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def taps(target):
    return [signed(target >> (8 * i), 8) for i in range(3)]


def wrap_less(a, b):
    return ((a - b) % PM_MOD) >> 16 == 1


class Track:
    """One track's detector state as the chapter defines it."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.pm = [0] * 4
        self.surv = [0] * 4
        self.line = []
        self.hist = [0, 0]
        self.steps = 0
        self.clean = 0

    def step(self, y, flags, target_in, target_out):
        """Runs one valid word, returns (valid, bit, y, s, flags) of step k - D."""
        t0, t1, t2 = taps(target_in)
        metrics = []
        for branch in range(8):
            bits = [(branch >> 2) & 1, (branch >> 1) & 1, branch & 1]
            ideal = sum((1 if b else -1) * t for b, t in zip(bits, (t0, t1, t2)))
            metrics.append(min(abs(y - ideal), MAG_MAX) ** 2)
        pm, surv = [], []
        for state in range(4):
            low, high = 2 * (state & 1), 2 * (state & 1) + 1
            cand_low = (self.pm[low] + metrics[2 * state]) % PM_MOD
            cand_high = (self.pm[high] + metrics[2 * state + 1]) % PM_MOD
            pick = high if wrap_less(cand_high, cand_low) else low
            pm.append(cand_high if pick == high else cand_low)
            surv.append(((self.surv[pick] << 1) | (state & 1)) & 0xFF)
        self.pm, self.surv = pm, surv
        best = 0
        for state in range(1, 4):
            if wrap_less(pm[state], pm[best]):
                best = state
        decision = (surv[best] >> 7) & 1
        out_y, out_flags = self.line[DELAY - 1] if len(self.line) >= DELAY else (0, 0)
        self.line = [(y, flags)] + self.line[:DELAY - 1]
        self.steps = min(self.steps + 1, WINDOW)
        self.clean = 0 if flags & FLAG_FREEZE else min(self.clean + 1, WINDOW)
        u0, u1, u2 = taps(target_out)
        ideal = ((1 if decision else -1) * u0 + (1 if self.hist[0] else -1) * u1 +
                 (1 if self.hist[1] else -1) * u2)
        self.hist = [decision, self.hist[0]]
        if self.steps < WINDOW:
            return (0, 0, 0, 0, 0)
        out_flags &= FLAG_ERASE | FLAG_SLIP | FLAG_PRE
        if self.clean < WINDOW:
            out_flags |= FLAG_FREEZE
        return (1, decision, y_of(out_y), ideal & 0x3FF, out_flags)


def y_of(value):
    return value & 0xFF


def channel(rng, count, target, noise):
    """Equalized samples of random bits through the target, with noise."""
    t0, t1, t2 = taps(target)
    bits = rng.integers(0, 2, count + 2) * 2 - 1
    ideal = t0 * bits[2:] + t1 * bits[1:-1] + t2 * bits[:-2]
    y = np.round(ideal + rng.normal(0, noise, count)).astype(int)
    return list(np.clip(y, -128, 127))


def pack_target(t0, t1, t2):
    return (t0 & 0xFF) | ((t1 & 0xFF) << 8) | ((t2 & 0xFF) << 16)


def build(seed, tracks, cycles):
    """Stimulus lines and the expected output of every cycle."""
    rng = np.random.default_rng(seed)
    frames = cycles // SLOTS
    stim = []
    targets = [[pack_target(32, 0, 0)] * frames for _ in range(SLOTS)]
    enables = [[0] * frames for _ in range(SLOTS)]
    samples = [[0] * frames for _ in range(SLOTS)]
    valids = [[0] * frames for _ in range(SLOTS)]
    flags = [[0] * frames for _ in range(SLOTS)]
    for track in range(tracks):
        start = int(rng.integers(2, 40))
        stop = frames
        # one disable and re-enable in the middle of the run
        gap = int(rng.integers(frames // 3, frames // 2))
        for frame in range(start, stop):
            enables[track][frame] = 0 if gap <= frame < gap + 20 else 1
        choices = [pack_target(32, 0, 0), pack_target(40, 20, -6),
                   pack_target(-70, 30, 12), pack_target(100, 90, 60),
                   pack_target(-128, -128, -128), pack_target(20, 10, 3)]
        change = sorted(int(x) for x in rng.integers(0, frames, 3))
        current = choices[track % len(choices)]
        for frame in range(frames):
            if change and frame == change[0]:
                change.pop(0)
                current = choices[int(rng.integers(0, len(choices)))]
            targets[track][frame] = current
        noise = [1.0, 4.0, 12.0, 30.0][track % 4]
        ys = channel(rng, frames, targets[track][0], noise)
        for frame in range(frames):
            valids[track][frame] = int(rng.random() < 0.75)
            samples[track][frame] = int(ys[frame]) & 0xFF
            value = 0
            if rng.random() < 0.02:
                value |= FLAG_FREEZE
            if rng.random() < 0.02:
                value |= FLAG_ERASE
            if rng.random() < 0.01:
                value |= FLAG_SLIP
            if rng.random() < 0.01:
                value |= FLAG_PRE
            flags[track][frame] = value

    state = [Track() for _ in range(SLOTS)]
    produced = []
    for cycle in range(cycles):
        slot, frame = cycle % SLOTS, cycle // SLOTS
        reset = cycle < RESET_CYCLES
        valid = valids[slot][frame] if not reset else 0
        enable = enables[slot][frame] if slot < tracks else 0
        target_row = [targets[t][frame] for t in range(SLOTS)]
        stim.append([int(reset), valid, slot, samples[slot][frame], flags[slot][frame]] +
                    [enables[t][frame] for t in range(SLOTS)] + target_row)
        word = (0, 0, 0, 0, 0)
        if not reset and slot < tracks:
            if not enable:
                state[slot].clear()
            elif valid:
                out_frame = (cycle + LATENCY - 1) // SLOTS
                target_out = targets[slot][min(out_frame, frames - 1)]
                word = state[slot].step(signed(samples[slot][frame], 8), flags[slot][frame],
                                        targets[slot][frame], target_out)
        produced.append((slot, word))
    # The check in cycle c samples the outputs just before the edge that ends
    # it, so it sees the word of input c - LATENCY.
    expect = []
    for cycle in range(cycles):
        source = cycle - LATENCY
        if source < RESET_CYCLES:
            expect.append([0, 0, 0, 0, 0, 0, 0])
            continue
        slot, word = produced[source]
        expect.append([1, word[0], slot, word[1], word[2], word[3], word[4]])
    return stim, expect


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tracks", type=int, default=4)
    parser.add_argument("--cycles", type=int, default=40000)
    args = parser.parse_args()
    stim, expect = build(args.seed, args.tracks, args.cycles)
    folder = Path(args.dir)
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "config.txt").write_text(f"{args.cycles:x}\n")
    with open(folder / "stim.txt", "w") as handle:
        for line in stim:
            handle.write(" ".join(f"{value:x}" for value in line) + "\n")
    with open(folder / "expect.txt", "w") as handle:
        for line in expect:
            handle.write(" ".join(f"{value:x}" for value in line) + "\n")
    valid = sum(line[1] for line in expect)
    if valid < args.cycles // 20:
        raise SystemExit(f"only {valid} valid words expected, the case is too thin")


if __name__ == "__main__":
    main()
