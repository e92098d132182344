"""Stimulus of the equalizer unit testbench, run through the chapter model."""

import argparse
from pathlib import Path

import numpy as np

import eq_model as model
from eq_model import SLOTS, TDET_DELAY

RESET_CYCLES = 8
STIM_FIELDS = 22
EXPECT_FIELDS = 7


def arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--taps", type=int, default=10)
    return parser.parse_args()


class Scenario:
    """What the testbench drives, frame by frame, for each track.

    A subclass or caller fills the per-track hooks; run() steps the model
    and records stimulus and expected lines.
    """

    def __init__(self, frames, taps, rng):
        self.frames = frames
        self.taps = taps
        self.rng = rng
        self.ctrl = [[0] * frames for _ in range(SLOTS)]
        self.eq_cfg = [[0] * frames for _ in range(SLOTS)]
        self.words = [[(0, 0, 0)] * frames for _ in range(SLOTS)]
        # ideal value s and flags of a track's step, as the tentative detector would give
        self.ideal = [dict() for _ in range(SLOTS)]
        self.tdet_flags = [dict() for _ in range(SLOTS)]
        self.tdet_first = [0] * SLOTS
        self.tdet_off = [set() for _ in range(SLOTS)]
        self.accesses = []
        self.ack_data = []
        self.ack_cycles = []
        self.resets = set()

    def set_ctrl(self, slot, first, value, last=None):
        for frame in range(first, self.frames if last is None else min(last, self.frames)):
            self.ctrl[slot][frame] = value

    def set_eq_cfg(self, slot, first, value, last=None):
        for frame in range(first, self.frames if last is None else min(last, self.frames)):
            self.eq_cfg[slot][frame] = value

    def access(self, cycle, write, slot, index, wdata=0):
        """Queue a FIR_COEF access; it is issued at `cycle` or once the one before it is acked."""
        self.accesses.append((cycle, write, slot, 0x100 + 4 * index, wdata))

    def run(self):
        eq = model.Equalizer(self.taps)
        cycles = RESET_CYCLES + self.frames * SLOTS + 2 * model.LATENCY
        stim_lines = []
        expect_lines = []
        queue = sorted(self.accesses, key=lambda access: access[0])
        busy = False
        reset_age = 0
        stats = {"words": 0, "errors": 0, "reads": 0, "writes": 0, "acks": 0}
        for cycle in range(cycles):
            slot = cycle % SLOTS
            frame = (cycle - RESET_CYCLES) // SLOTS
            in_reset = cycle < RESET_CYCLES or frame in self.resets
            inside = 0 <= frame < self.frames and not in_reset
            ctrl = [self.ctrl[t][frame] if inside else 0 for t in range(SLOTS)]
            cfg = [self.eq_cfg[t][frame] if inside else 0 for t in range(SLOTS)]
            itr = self.words[slot][frame] if inside else (0, 0, 0)

            tdet = (0, 0, 0, 0, 0)
            if inside and frame >= self.tdet_first[slot] and frame not in self.tdet_off[slot]:
                newest = eq.step_due(slot)
                if newest is not None and newest - TDET_DELAY >= 0:
                    step = newest - TDET_DELAY
                    y = eq.y_of(slot, step)
                    s = self.ideal[slot].get(step)
                    if y is not None and s is not None:
                        tdet = (1, slot, y & 0xFF, s & 0x3FF, self.tdet_flags[slot].get(step, 0))
                        stats["errors"] += 1

            ureg = (0, 0, 0, 0, 0)
            if not in_reset and queue and not busy and queue[0][0] <= cycle:
                _, write, track, addr, wdata = queue.pop(0)
                ureg = (1, write, track, addr, wdata)
                busy = True
                stats["writes" if write else "reads"] += 1

            seen = eq.cycle(slot, itr, tdet, ctrl, cfg, ureg, in_reset)
            if seen[4]:
                busy = False
                stats["acks"] += 1
                self.ack_data.append(seen[5])
                self.ack_cycles.append(cycle)
            if in_reset:
                busy = False
                reset_age = 0
            else:
                reset_age += 1
            if seen[0]:
                stats["words"] += 1
            known = 1 if reset_age > model.LATENCY else 0

            stim_lines.append(" ".join(f"{v:x}" for v in (
                int(in_reset), itr[0], itr[1] & 0x3FF, itr[2],
                tdet[0], tdet[1], tdet[2], tdet[3], tdet[4],
                *ureg, *ctrl, *cfg)))
            expect_lines.append(" ".join(f"{v:x}" for v in (known, *seen[:5], seen[5])))
        if queue:
            raise RuntimeError(f"{len(queue)} accesses never issued")
        stats["updates"] = eq.updates
        stats["skipped"] = eq.skipped
        return stim_lines, expect_lines, stats, eq


def write_case(scenario, directory, require=()):
    stim_lines, expect_lines, stats, eq = scenario.run()
    for key in require:
        if stats.get(key, 0) == 0:
            raise RuntimeError(f"the case holds no {key}")
    out = Path(directory)
    out.mkdir(parents=True, exist_ok=True)
    (out / "config.txt").write_text(f"{len(stim_lines):x}\n")
    (out / "stim.txt").write_text("\n".join(stim_lines) + "\n")
    (out / "expect.txt").write_text("\n".join(expect_lines) + "\n")
    (out / "stats.txt").write_text("".join(f"{k} {v}\n" for k, v in stats.items()))
    print("case:", ", ".join(f"{k} {v}" for k, v in stats.items()))
    return stats, eq


def random_samples(rng, count, amplitude=200):
    return rng.integers(-amplitude, amplitude + 1, count)


def random_traffic(scenario, rng, skip=0.1, flag_rate=0.01):
    """Valid words with random samples, skips and flags on every track."""
    for slot in range(SLOTS):
        for frame in range(scenario.frames):
            valid = int(rng.random() >= skip)
            flags = 0
            if rng.random() < flag_rate:
                flags = int(rng.choice([model.FLAG_FREEZE, model.FLAG_ERASE | model.FLAG_FREEZE,
                                        model.FLAG_SLIP, model.FLAG_PRE]))
            sample = int(rng.integers(-512, 512)) if valid else 0
            scenario.words[slot][frame] = (valid, sample & 0x3FF, flags if valid else 0)
        for step in range(scenario.frames):
            scenario.ideal[slot][step] = int(rng.integers(-120, 121))
            if rng.random() < flag_rate:
                scenario.tdet_flags[slot][step] = model.FLAG_FREEZE
