"""Stimulus, closed-loop model and lock measurement of the acquisition testbench (tb_acq), where the
preamble qualifier steers the timing recovery through its data-aided errors and zero-phase step."""

import math
from pathlib import Path

import numpy as np

import itr_unit_model
import pqual_model
from itr_stim import ONE, PERIOD_MAX, PERIOD_MIN, SLOTS, Stimulus, epochs, model_inputs

FLAG_PRE = 8
SYNC_MARK = 0xB4D28E5A
LATENCY = 8
ITR_RESET_SLOT = 3


def pre_cfg(length=256, det_blocks=1, acq_len=24, amp=128, enable=True):
    return int(enable) | length << 4 | det_blocks << 14 | acq_len << 16 | amp << 24


def itr_loop(kp_acq, ki_acq, kp_trk, ki_trk):
    return 1 | kp_acq << 8 | ki_acq << 13 | kp_trk << 20 | ki_trk << 25


# recommended gains of the timing recovery chapter, by bit rate
GAINS = {20: (4, 1, 8, 6), 50: (5, 2, 9, 7), 80: (6, 3, 10, 8)}
SAMPLE_RATE = 250.0 / 3.0


class AcqStimulus(Stimulus):
    """Per-cycle input of tb_acq: the timing recovery inputs plus the qualifier's registers."""

    def __init__(self, cycles, rng, tracks_per_lane=SLOTS):
        super().__init__(cycles, rng, tracks_per_lane)
        n = self.cycles
        self.pre_cfg = np.zeros((SLOTS, n), dtype=np.int64)
        self.pre_search = np.zeros((SLOTS, n), dtype=np.int64)
        self.gain_state = np.full((SLOTS, n), 0x800100, dtype=np.int64)
        self.sector_arm = np.zeros(n, dtype=int)
        self.scenes = {}

    def arm(self, slot, cycle):
        self.sector_arm[cycle] |= 1 << slot


def readback(rng, frames, period, start, bits_before, length, amplitude, pw50_bits=1.6, noise=3.0,
             dropout=0, silence=False):
    """ADC-rate samples of random bits, the 1100 preamble of `length` bits, the sync mark of the
    top-level tests and random bits again.

    The bit cells start at sample time `start`, so bit j of the preamble has its centre at
    start + (bits_before + j + 0.5) * period samples. A dropout of `dropout` bits leaves only the
    noise up to the start of that preamble bit, and `silence` leaves only the noise before the
    preamble. Returns the samples and the centre of the first preamble bit.
    """
    total = int((frames - start) / period) + 8
    bits = rng.integers(0, 2, total) * 2 - 1
    pattern = np.array([1, 1, -1, -1])
    bits[bits_before:bits_before + length] = np.resize(pattern, length)
    if length:
        mark = [1 if (SYNC_MARK >> (31 - k)) & 1 else -1 for k in range(32)]
        bits[bits_before + length:bits_before + length + 32] = mark
    changes = np.flatnonzero(np.diff(bits)) + 1
    edges = start + changes * period
    heights = (bits[changes] - bits[changes - 1]) / 2.0
    width = pw50_bits * period / 2.0

    def level_at(times):
        level = np.full(len(times), (bits[0] + bits[-1]) / 2.0)
        for first in range(0, len(edges), 256):
            edge = edges[first:first + 256]
            height = heights[first:first + 256]
            level += (height[None, :] * (2 / math.pi) *
                      np.arctan((times[:, None] - edge[None, :]) / width)).sum(axis=1)
        return level

    level = level_at(np.arange(frames, dtype=float))
    # scale so that the preamble's bit centres read +-amplitude
    first_centre = start + (bits_before + 0.5) * period
    centres = first_centre + period * np.arange(16, 64)
    scale = amplitude / max(1e-9, np.abs(level_at(centres)).mean())
    level = level * scale
    if dropout:
        level[:max(0, int(first_centre + (dropout - 0.5) * period))] = 0.0
    if silence:
        level[:max(0, int(first_centre - 0.5 * period))] = 0.0
    level = level + rng.normal(0, noise, frames)
    return np.clip(np.round(level), -512, 511).astype(int), first_centre


def closed_loop(stim):
    """Run the qualifier and the timing recovery together; returns per-cycle expectations."""
    model_inputs(stim)
    n = stim.cycles
    expect = [None] * n
    words = {}
    for begin, end in epochs(stim):
        unit = itr_unit_model.Unit(stim, stim.tracks_per_lane)
        qual = pqual_model.Qualifier(stim, stim.tracks_per_lane, unit.freq_at)
        for cycle in range(begin, end):
            regs = qual.begin_cycle(cycle)
            stim.pqual_search[cycle] = regs["search"]
            stim.pqual_acq[cycle] = regs["acq"]
            valid, track, terr, freeze = regs["terr"]
            stim.terr_valid[cycle], stim.terr_track[cycle] = valid, track
            stim.terr[cycle], stim.terr_freeze[cycle] = terr & 0xFFF, freeze
            bits, value = regs["step"]
            for slot in range(SLOTS):
                if (bits >> slot) & 1:
                    stim.pstep_cycles[slot].add(cycle)
                    stim.pstep_value[cycle] = value
            stim.pre_mark[cycle] = regs["mark"]
            unit.step(cycle)

            # the word leaving the timing recovery in this cycle
            itr_track = ITR_RESET_SLOT if cycle == begin else cycle % SLOTS
            result = unit.out.get(cycle)
            word = (False, 0, 0)
            slip = False
            if result is not None:
                slip = result["slip"]
                if result["word"] is not None:
                    value_out, flags = result["word"]
                    if cycle > begin and (stim.pre_mark[cycle - 1] >> result["slot"]) & 1:
                        flags |= FLAG_PRE
                    word = (True, value_out, flags)
                    words.setdefault(result["slot"], []).append(
                        (cycle, value_out, flags, result["time"]))
            qual.step(cycle, (word[0], word[1] & 0x3FF, word[2]), itr_track)
            expect[cycle] = {"itr": (int(word[0]), itr_track, word[1], word[2], int(slip)),
                             "freq": [unit.freq_at(slot, cycle) for slot in range(SLOTS)]}
        for cycle in range(begin, end):
            expect[cycle]["pqual"] = qual.trace[cycle]
    return expect, words


def lock_figures(stim, words):
    """First preamble bit from which timing and frequency stay locked until the loop goes over to
    tracking, per scene. The tentative detector is not in this testbench, so the words after the
    handover carry no timing error and are left out."""
    figures = {}
    for slot, scene in stim.scenes.items():
        period = scene["period"]
        centre0 = scene["centre"]
        length = scene["length"]
        errors = []
        for cycle, _, _, time in words.get(slot, []):
            position = (time - centre0) / period
            bit = round(position)
            if 0 <= bit < length and not scene["tracking"](cycle):
                freq = scene["freq"](cycle)
                errors.append((bit, position - bit, freq / (period * ONE) - 1.0))
        lock = None
        for index in range(len(errors)):
            tail = errors[index:]
            if len(tail) < 32:
                break
            ok = True
            for start in range(len(tail) - 15):
                window = [e[1] for e in tail[start:start + 16]]
                if abs(sum(window) / 16) > 0.05:
                    ok = False
                    break
            if ok and all(abs(e[2]) <= 0.001 for e in tail):
                lock = errors[index][0]
                break
        figures[slot] = lock
    return figures


def write_acq_case(stim, directory):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    n = stim.cycles
    assert ((stim.period >= PERIOD_MIN) & (stim.period <= PERIOD_MAX)).all(), "illegal period"
    expect, words = closed_loop(stim)

    lines = []
    for cycle in range(n):
        fields = [stim.rst[cycle], stim.valid[cycle], stim.sample[cycle] & 0x3FF, stim.flags[cycle],
                  stim.sector_arm[cycle], *(stim.ctrl[:, cycle] & 0xFFFFFFFF), *stim.period[:, cycle],
                  *stim.start[:, cycle], *(stim.loop[:, cycle] & 0xFFFFFFFF),
                  *(stim.slip[:, cycle] & 0xFFFFFFFF), *(stim.pre_cfg[:, cycle] & 0xFFFFFFFF),
                  *(stim.gain_state[:, cycle] & 0xFFFFFFFF),
                  *(stim.pre_search[:, cycle] & 0xFFFFFFFF)]
        lines.append(" ".join(f"{int(v):x}" for v in fields))
    (directory / "stim.txt").write_text("\n".join(lines) + "\n")
    (directory / "config.txt").write_text(f"{n:x}\n")

    lines = []
    stats = {"words": 0, "pre_flags": 0, "steps": 0, "gain_loads": 0, "terr_words": 0,
             "gerr_words": 0, "lock_cycles": 0, "tone_misses": 0}
    for cycle in range(n):
        entry = expect[cycle]
        if entry is None:
            lines.append("0" + " 0" * 29)
            continue
        valid, track, value, flags, slip = entry["itr"]
        q = entry["pqual"]
        gerr_valid, gerr_track, gerr = q["gerr"]
        terr_valid, terr_track, terr, terr_freeze = q["terr"]
        step_bits, step_value = q["step"]
        fields = [1, valid, track, value & 0x3FF, flags, slip, *entry["freq"],
                  q["search"], q["acq"], q["lock"], q["gain_load"], *q["gain"],
                  gerr_valid, gerr_track, gerr & 0x7FF, terr_valid, terr_track, terr & 0xFFF,
                  terr_freeze, step_bits, step_value & 0xFFFFFF, q["mark"], q["miss"],
                  q["tone_miss"]]
        lines.append(" ".join(f"{int(v):x}" for v in fields))
        stats["words"] += valid
        stats["pre_flags"] += bool(flags & FLAG_PRE)
        stats["steps"] += bin(step_bits).count("1")
        stats["gain_loads"] += bin(q["gain_load"]).count("1")
        stats["terr_words"] += terr_valid
        stats["gerr_words"] += gerr_valid
        stats["lock_cycles"] += bool(q["lock"])
        stats["tone_misses"] += bin(q["miss"]).count("1")
    (directory / "expect.txt").write_text("\n".join(lines) + "\n")
    summary = ", ".join(f"{key} {value}" for key, value in stats.items())
    print(f"{n} cycles, {summary}")
    return stats, expect, words
