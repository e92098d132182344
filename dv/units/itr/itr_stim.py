"""Stimulus and model expectation of the timing recovery unit testbench."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import itr_unit_model  # noqa: E402
from rftmodel import itr as model_itr  # noqa: E402
from rftmodel import regmap  # noqa: E402
from rftmodel.fe import Word  # noqa: E402
from rftmodel.fixed import wrap  # noqa: E402

SLOTS = 4
ONE = 1 << 21
PERIOD_MIN = 0x2028F6
PERIOD_MAX = 0xA00000
LATENCY = 8
FLAG_ERASE = 1
FLAG_FREEZE = 2
FLAG_SLIP = 4
FLAG_PRE = 8
EVT_SLIP_BIT = 1 << 4
FULL_SCALE = 511


def period_of(ratio):
    """TRK_BIT_PERIOD of a baud-to-sample ratio, clamped to the legal range."""
    return min(PERIOD_MAX, max(PERIOD_MIN, round(ONE / ratio)))


def step_code(samples):
    """TRK_PHASE_STEP code of a step in samples (14 fractional bits)."""
    code = round(samples * (1 << 14))
    code = max(-(1 << 15), min((1 << 15) - 1, code))
    return code & 0xFFFF


def recorded_signal(rng, frames, period, amplitude=380, pw50_bits=1.6, noise=3.0):
    """Samples of a random NRZ pattern read back through a Lorentzian pulse."""
    bit_time = period / ONE
    bits = rng.integers(0, 2, int(frames / bit_time) + 64) * 2 - 1
    changes = np.flatnonzero(np.diff(bits)) + 1
    edges = (changes - 32) * bit_time + rng.uniform(0, bit_time)
    heights = (bits[changes] - bits[changes - 1]) / 2.0
    times = np.arange(frames, dtype=float)
    width = pw50_bits * bit_time / 2.0
    level = np.zeros(frames)
    for start in range(0, len(edges), 256):
        edge = edges[start:start + 256]
        height = heights[start:start + 256]
        level += (height[None, :] * (2 / math.pi) *
                  np.arctan((times[:, None] - edge[None, :]) / width)).sum(axis=1)
    level -= level.mean()
    level = level * amplitude / max(1.0, np.abs(level).max()) + rng.normal(0, noise, frames)
    return np.clip(np.round(level), -512, FULL_SCALE).astype(int)


class Stimulus:
    """Per-cycle input of rft_itr for one test."""

    def __init__(self, cycles, rng, tracks_per_lane=SLOTS):
        self.cycles = cycles + 2 * LATENCY
        self.rng = rng
        self.tracks_per_lane = tracks_per_lane
        n = self.cycles
        self.rst = np.zeros(n, dtype=int)
        self.valid = np.zeros(n, dtype=int)
        self.sample = np.zeros(n, dtype=int)
        self.flags = np.zeros(n, dtype=int)
        self.ctrl = np.zeros((SLOTS, n), dtype=np.int64)
        self.period = np.full((SLOTS, n), 0x400000, dtype=np.int64)
        self.start = np.zeros((SLOTS, n), dtype=np.int64)
        self.loads = [[] for _ in range(SLOTS)]
        self.steps = [[] for _ in range(SLOTS)]
        # loop registers: random fields, loop off unless a test turns it on
        self.loop = np.array([[int(rng.integers(0, 1 << 32)) & ~1] * n for _ in range(SLOTS)],
                             dtype=np.int64)
        self.slip = np.array([[int(rng.integers(0, 1 << 32))] * n for _ in range(SLOTS)],
                             dtype=np.int64)
        # tentative detector and preamble qualifier inputs
        self.tdet_valid = np.zeros(n, dtype=int)
        self.tdet_track = np.zeros(n, dtype=int)
        self.tdet_y = np.zeros(n, dtype=int)
        self.tdet_s = np.zeros(n, dtype=int)
        self.tdet_flags = np.zeros(n, dtype=int)
        self.pqual_search = np.zeros(n, dtype=int)
        self.pqual_acq = np.zeros(n, dtype=int)
        self.terr_valid = np.zeros(n, dtype=int)
        self.terr_track = np.zeros(n, dtype=int)
        self.terr = np.zeros(n, dtype=int)
        self.terr_freeze = np.zeros(n, dtype=int)
        self.psteps = [[] for _ in range(SLOTS)]
        self.pre_mark = np.zeros(n, dtype=int)
        # register bits that the unit must ignore
        self.noise = [int(rng.integers(0, 1 << 32)) & ~1 for _ in range(SLOTS)]
        self.ctrl[:, :] = np.array(self.noise, dtype=np.int64)[:, None]
        self.notes = []

    @property
    def frames(self):
        return self.cycles // SLOTS

    def cycle(self, slot, frame):
        return frame * SLOTS + slot

    def frame_cycles(self, slot, first=0, last=None):
        last = self.frames if last is None else last
        return np.arange(first, last) * SLOTS + slot

    def enable(self, slot, first, last=None, on=True):
        """ENABLE over every cycle from the slot's frame `first` up to its frame `last`."""
        last = self.frames if last is None else last
        cycles = np.arange(self.cycle(slot, first), min(self.cycles, self.cycle(slot, last)))
        if on:
            self.ctrl[slot, cycles] |= 1
        else:
            self.ctrl[slot, cycles] &= ~1

    def set_period(self, slot, period, first=0):
        self.period[slot, self.cycle(slot, first):] = period

    def set_start(self, slot, start, first=0):
        self.start[slot, self.cycle(slot, first):] = start

    def play(self, slot, samples, first=0):
        cycles = self.frame_cycles(slot, first, first + len(samples))
        keep = cycles < self.cycles
        self.sample[cycles[keep]] = np.asarray(samples)[keep]
        self.valid[cycles[keep]] = 1

    def invalidate(self, slot, frames):
        for frame in frames:
            self.valid[self.cycle(slot, frame)] = 0

    def flag(self, slot, frame, value):
        self.flags[self.cycle(slot, frame)] |= value

    def phase_load(self, slot, cycle):
        self.loads[slot].append(int(cycle))

    def phase_step(self, slot, cycle, code):
        self.steps[slot].append((int(cycle), int(code) & 0xFFFF))

    def qualifier_step(self, slot, cycle, value):
        """A zero-phase step pulse; a second pulse in a cycle already taken is left out."""
        if any(c == cycle for steps in self.psteps for c, _ in steps) or not 0 <= cycle < self.cycles:
            return
        self.psteps[slot].append((int(cycle), int(value) & 0xFFFFFF))

    def set_loop(self, slot, value, first_cycle=0):
        self.loop[slot, first_cycle:] = value

    def set_slip(self, slot, value, first_cycle=0):
        self.slip[slot, first_cycle:] = value

    def reset(self, first, last):
        self.rst[first:last] = 1

    def random_flags(self, slot, rate, values=(FLAG_ERASE | FLAG_FREEZE, FLAG_FREEZE)):
        for frame in range(self.frames):
            if self.rng.random() < rate:
                self.flag(slot, frame, int(self.rng.choice(values)))

    def flag_between_strobes(self, slot, first, count):
        """Flag samples that no strobe of the nominal timing uses as a tap."""
        period = self.period[slot, self.cycle(slot, first)] / ONE
        start = self.start[slot, self.cycle(slot, first)] / 65536
        used = set()
        time = 1 + start
        while time < self.frames:
            base = int(math.floor(time))
            used.update(range(base - 1, base + 3))
            time += period
        free = [n for n in range(8, self.frames - first - 8) if n not in used]
        picks = free[::max(1, len(free) // count)][:count]
        for n in picks:
            self.flag(slot, first + n, FLAG_ERASE | FLAG_FREEZE)
        self.notes.append(f"slot {slot}: {len(picks)} flags on samples between strobes")
        return len(picks)


class TrackImages:
    """Register images of one track, as rftmodel.itr.TimingRecovery reads them."""

    def __init__(self, stim, slot):
        self.stim = stim
        self.slot = slot

    def value(self, offset, cycle):
        if offset == regmap.TRK_CTRL:
            return int(self.stim.ctrl[self.slot, cycle])
        if offset == regmap.TRK_BIT_PERIOD:
            return int(self.stim.period[self.slot, cycle])
        if offset == regmap.TRK_START_PHASE:
            return int(self.stim.start[self.slot, cycle])
        raise KeyError(offset)


def epochs(stim):
    """Cycle ranges between resets."""
    spans = []
    begin = None
    for cycle in range(stim.cycles + 1):
        active = cycle < stim.cycles and not stim.rst[cycle]
        if active and begin is None:
            begin = cycle
        if not active and begin is not None:
            spans.append((begin, cycle))
            begin = None
    return spans


def model_epoch(stim, begin, end):
    """Cycle model of rft_itr over one epoch: output words and slips."""

    def commands(slot):
        loads = [c for c in stim.loads[slot] if begin <= c < end]
        steps = [(c, v) for c, v in stim.steps[slot] if begin <= c < end]
        return loads, steps

    words = [Word(c, c % SLOTS, bool(stim.valid[c]), int(stim.sample[c]), int(stim.flags[c]))
             for c in range(begin, end)]
    unit = model_itr.TimingRecovery(stim.tracks_per_lane, lambda slot: TrackImages(stim, slot), commands)
    out = unit.run(words)
    return out, unit.slips


def model_runs(stim, begin, end):
    """Expected words of every run through rftmodel.itr.itr_track.

    A run lasts while its track stays enabled within one epoch. Commands are
    taken by the track's first word in their own cycle or later.
    """
    expected = {}
    for slot in range(stim.tracks_per_lane):
        first_frame = -(-(begin - slot) // SLOTS)
        cycles = [c for c in range(first_frame * SLOTS + slot, end, SLOTS)]
        run = None
        load_cycles = sorted(c for c in stim.loads[slot] if begin <= c < end)
        step_writes = sorted(s for s in stim.steps[slot] if begin <= s[0] < end)

        def close(run):
            if run is None or not any(v is not None for v in run["x"]):
                return
            out = model_itr.itr_track(run["x"], run["flags"], run["period"], run["start"],
                                      run["steps"], run["loads"])
            for frame, value, flags in out:
                cycle = run["cycles"][0] + frame * SLOTS
                expected[cycle] = (slot, value, flags)

        for index, cycle in enumerate(cycles):
            taken_loads = [c for c in load_cycles if c <= cycle]
            taken_steps = [s for s in step_writes if s[0] <= cycle]
            load_cycles = [c for c in load_cycles if c > cycle]
            step_writes = [s for s in step_writes if s[0] > cycle]
            enabled = bool(stim.ctrl[slot, cycle] & 1)
            if not enabled:
                close(run)
                run = None
                continue
            if run is None:
                if not stim.valid[cycle] and not taken_loads and not taken_steps:
                    continue
                run = {"cycles": [], "x": [], "flags": [], "period": [], "start": [],
                       "steps": {}, "loads": []}
            frame = len(run["cycles"])
            run["cycles"].append(cycle)
            run["x"].append(int(stim.sample[cycle]) if stim.valid[cycle] else None)
            run["flags"].append(int(stim.flags[cycle]))
            run["period"].append(int(stim.period[slot, cycle]))
            run["start"].append(int(stim.start[slot, cycle]))
            for _, value in taken_steps:
                run["steps"][frame] = value
            if taken_loads:
                run["loads"].append(frame)
        close(run)
    return expected


def loop_features(stim):
    """True when the case uses the loop, the detector or the qualifier inputs."""
    return bool((stim.loop & 1).any() or stim.tdet_valid.any() or stim.terr_valid.any()
                or any(stim.psteps) or stim.pre_mark.any())


def model_inputs(stim):
    """Command tables in the form the unit model reads."""
    stim.load_cycles = [set(stim.loads[slot]) for slot in range(SLOTS)]
    stim.step_cycles = [dict(stim.steps[slot]) for slot in range(SLOTS)]
    stim.pstep_cycles = [set(c for c, _ in stim.psteps[slot]) for slot in range(SLOTS)]
    stim.pstep_value = {}
    for slot in range(SLOTS):
        for cycle, value in stim.psteps[slot]:
            stim.pstep_value[cycle] = wrap(value, 24)


def write_case(stim, directory, require=()):
    """Write stim.txt, config.txt and expect.txt, and check the scenario."""
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    n = stim.cycles
    for slot in range(SLOTS):
        for cycle, code in stim.steps[slot]:
            assert 0 <= cycle < n and 0 <= code <= 0xFFFF
    assert ((stim.period >= PERIOD_MIN) & (stim.period <= PERIOD_MAX)).all(), "illegal period"
    pstep_cycles = [c for slot in range(SLOTS) for c, _ in stim.psteps[slot]]
    assert len(pstep_cycles) == len(set(pstep_cycles)), "one qualifier step per cycle"
    model_inputs(stim)

    expect = [None] * n
    freq = np.zeros((SLOTS, n), dtype=np.int64)
    for begin, end in epochs(stim):
        out, changes = itr_unit_model.expected(stim, stim.tracks_per_lane, begin, end)
        for cycle, result in out.items():
            if cycle < end:
                expect[cycle] = result
        for cycle, slot, period in changes:
            if cycle < end:
                freq[slot, cycle:end] = period

    if not loop_features(stim):
        # with the loop off the unit model must agree with the reference
        # model's cycle and run models word for word
        cycle_words = {}
        slips = {}
        run_words = {}
        for begin, end in epochs(stim):
            out, epoch_slips = model_epoch(stim, begin, end)
            cycle_words.update({w.cycle: (w.slot, w.value, w.flags) for w in out
                                if w.cycle < end and w.valid})
            slips.update({c: s for c, s in epoch_slips if c < end})
            run_words.update({c: w for c, w in model_runs(stim, begin, end).items() if c < end})
        mine = {c: (r["slot"], *r["word"]) for c, r in enumerate(expect)
                if r is not None and r["word"] is not None}
        mine_slips = {c: r["slot"] for c, r in enumerate(expect) if r is not None and r["slip"]}
        if cycle_words != run_words:
            diff = sorted(set(cycle_words.items()) ^ set(run_words.items()))[:10]
            raise SystemExit(f"itr_track and TimingRecovery disagree: {diff}")
        if mine != cycle_words or mine_slips != slips:
            diff = sorted(set(mine.items()) ^ set(cycle_words.items()))[:10]
            raise SystemExit(f"the unit model and the reference model disagree: {diff}")

    lines = []
    for cycle in range(n):
        loads = sum(1 << s for s in range(SLOTS) if cycle in stim.load_cycles[s])
        step_valid = 0
        step_value = [0] * SLOTS
        for slot in range(SLOTS):
            if cycle in stim.step_cycles[slot]:
                step_valid |= 1 << slot
                step_value[slot] = stim.step_cycles[slot][cycle]
        pstep_valid = 0
        pstep_value = 0
        for slot in range(SLOTS):
            for c, value in stim.psteps[slot]:
                if c == cycle:
                    pstep_valid |= 1 << slot
                    pstep_value = value
        fields = [stim.rst[cycle], stim.valid[cycle], stim.sample[cycle] & 0x3FF,
                  stim.flags[cycle], loads, step_valid, *step_value,
                  *(stim.ctrl[:, cycle] & 0xFFFFFFFF), *stim.period[:, cycle], *stim.start[:, cycle],
                  *(stim.loop[:, cycle] & 0xFFFFFFFF), *(stim.slip[:, cycle] & 0xFFFFFFFF),
                  stim.tdet_valid[cycle], stim.tdet_track[cycle], stim.tdet_y[cycle] & 0xFF,
                  stim.tdet_s[cycle] & 0x3FF, stim.tdet_flags[cycle],
                  stim.pqual_search[cycle], stim.pqual_acq[cycle], stim.terr_valid[cycle],
                  stim.terr_track[cycle], stim.terr[cycle] & 0xFFF, stim.terr_freeze[cycle],
                  pstep_valid, pstep_value, stim.pre_mark[cycle]]
        lines.append(" ".join(f"{int(v):x}" for v in fields))
    (directory / "stim.txt").write_text("\n".join(lines) + "\n")
    (directory / "config.txt").write_text(f"{n:x}\n")

    lines = []
    stats = {"words": 0, "slips": 0, "slip_flags": 0, "saturated": 0, "flagged": 0, "pre_flags": 0,
             "loop_frames": 0}
    for cycle in range(n):
        result = expect[cycle]
        freq_fields = " ".join(f"{int(v):x}" for v in freq[:, cycle])
        if result is None:
            lines.append(f"0 0 0 0 0 0 {freq_fields}")
            continue
        slot = result["slot"]
        word = result["word"]
        value, flags = word if word is not None else (0, 0)
        lines.append(f"1 {int(word is not None):x} {slot:x} {value & 0x3FF:x} {flags:x} "
                     f"{int(result['slip']):x} {freq_fields}")
        stats["slips"] += result["slip"]
        stats["loop_frames"] += int(stim.loop[slot, cycle - 8] & 1)
        stats[f"slips_slot{slot}"] = stats.get(f"slips_slot{slot}", 0) + result["slip"]
        if word is not None:
            stats["words"] += 1
            stats["slip_flags"] += bool(flags & FLAG_SLIP)
            stats["saturated"] += value in (-512, FULL_SCALE)
            stats["flagged"] += bool(flags & (FLAG_ERASE | FLAG_FREEZE))
            stats["pre_flags"] += bool(flags & FLAG_PRE)
    (directory / "expect.txt").write_text("\n".join(lines) + "\n")

    for slot in range(SLOTS):
        stats.setdefault(f"slips_slot{slot}", 0)
    summary = ", ".join(f"{key} {value}" for key, value in stats.items())
    print(f"{n} cycles, {summary}")
    for note in stim.notes:
        print(note)
    for key in require:
        if stats[key] == 0:
            raise SystemExit(f"the scenario was meant to produce {key} and produced none")
    if stats["words"] == 0:
        raise SystemExit("the scenario produced no output word")
    return stats


def arguments():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    return parser.parse_args()
