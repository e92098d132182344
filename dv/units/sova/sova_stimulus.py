"""Stimulus and expected decisions of tb_sova, from the reference model.

A test's PRE script names one scenario, and run() writes it into the test
folder: the detector input words (eq.txt), the ACS words that the model's
front half produces with their restart bits (acs.txt, for the back-half
test), the register image
changes (regs.txt), the unit register bus requests (ureg.txt) and the
expected output word of every cycle (expect.txt). The random scenarios hold
ACS words alone and serve only the back-half test.
"""

import argparse
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rftmodel import regmap, sova  # noqa: E402
from rftmodel.bmu import NUM_CTX, quantize_context  # noqa: E402
from rftmodel.fe import Word  # noqa: E402

FRAME_LEN = 4
FIR_TAPS = 10
OUT_LATENCY = sova.ACS_LATENCY + sova.OUT_LATENCY

# register codes of regs.txt
REG_CODES = {regmap.TRK_CTRL: 0, regmap.DET_CFG: 1, regmap.DET_TARGET: 2}

# unit register bus schedule: stage writes every STAGE_GAP cycles, the commit
# after the last of them, and the next context COMMIT_GAP cycles later
STAGE_GAP = 4
COMMIT_GAP = 10
STAGE_OFFSETS = (regmap.DET_STAGE_P1, regmap.DET_STAGE_P2, regmap.DET_STAGE_ADD,
                 regmap.DET_STAGE_WEIGHT, regmap.DET_STAGE_TB0, regmap.DET_STAGE_TB1)
CONTEXT_SPAN = STAGE_GAP * len(STAGE_OFFSETS) + COMMIT_GAP

ENABLE = 1 << regmap.CTRL_ENABLE
EUCLID = 1 << regmap.CTRL_EUCLID


@dataclass
class TrackPlan:
    """How one track is driven: steps per frame, noise and detector mode."""

    ratio: float
    noise: float
    euclid: bool
    delta_shift: int
    target: tuple
    flag_rate: float = 0.0
    # (cycle, TRK_CTRL) changes after the first enable
    ctrl_changes: list = field(default_factory=list)
    # frames after a job's raise at which a restart pulse lands, in turn
    kill_offsets: list = field(default_factory=list)
    # cycles from the scenario's enable cycle to the track's first ENABLE
    enable_delay: int = -1


@dataclass
class Scenario:
    name: str
    tracks_per_lane: int
    cycles: int
    enable_cycle: int
    plans: list
    # (slot, cycle) of a commit of new parameters under traffic
    late_commits: list = field(default_factory=list)


def scenarios():
    """The scenarios, each with its own mix of rates, modes and events."""
    full = Scenario("full", 4, 9000, 1200, [
        TrackPlan(1.0, 10.0, True, 7, (32, 16, -8)),
        TrackPlan(1.0, 12.0, False, 6, (30, 12, -6)),
        TrackPlan(1.0, 14.0, True, 2, (28, 14, 0), flag_rate=0.01),
        TrackPlan(1.0, 11.0, False, 8, (34, 10, -10)),
    ], late_commits=[(1, 5000)])
    mixed = Scenario("mixed", 4, 24000, 1200, [
        TrackPlan(0.97, 12.0, True, 7, (32, 16, -8), flag_rate=0.02),
        TrackPlan(0.55, 12.0, False, 6, (30, 12, -6),
                  ctrl_changes=[(9001, 0), (9003, ENABLE)]),
        TrackPlan(0.31, 14.0, True, 8, (28, 14, 0),
                  ctrl_changes=[(14000, ENABLE)]),
        TrackPlan(0.24, 11.0, False, 3, (34, 10, -10),
                  ctrl_changes=[(8000, 0), (11500, ENABLE)]),
    ], late_commits=[(3, 16000)])
    mixed2 = Scenario("mixed2", 2, 14000, 1200, [
        TrackPlan(0.81, 12.0, False, 6, (32, 16, -8), flag_rate=0.01,
                  ctrl_changes=[(7000, ENABLE | EUCLID)]),
        TrackPlan(0.43, 12.0, True, 7, (30, 12, -6),
                  ctrl_changes=[(6000, 0), (6001, ENABLE | EUCLID)]),
    ])
    # Tracks 0 and 1 start in the same frame, so track 1 raises its first job
    # one cycle after track 0 and waits 20 cycles for the engine. Its first
    # restart lands in the cycle in which the engine would take that job.
    restart = Scenario("restart", 4, 24000, 1200, [
        TrackPlan(1.0, 11.0, True, 6, (32, 16, -8), enable_delay=0),
        TrackPlan(1.0, 12.0, True, 6, (30, 12, -6), enable_delay=0,
                  kill_offsets=[4] + list(range(8)) * 2),
        TrackPlan(0.8, 12.0, False, 5, (28, 14, 0), kill_offsets=[1, 3, 5]),
        TrackPlan(0.95, 11.0, True, 7, (34, 10, -10), kill_offsets=[0, 1, 0, 1, 0, 1, 0, 1]),
    ])
    return [full, mixed, mixed2, restart]


def det_target(target):
    return sum((value & 0xFF) << (8 * index) for index, value in enumerate(target))


def det_cfg(delta_shift):
    # Euclidean weight 8 * 2^-5, as the detector chapter suggests for A near 32
    return delta_shift | (8 << 4) | (5 << 8)


def context_values(rng, target, context):
    """Stage register values of one context from made-up statistics."""
    p1 = rng.uniform(-0.35, 0.6)
    p2 = rng.uniform(-0.3, 0.25)
    bias = rng.uniform(-3.0, 3.0)
    variance = rng.uniform(20.0, 90.0)
    return quantize_context(p1, p2, bias, variance, 20.0, target, context)


class Bus:
    """Unit register bus requests, one at a time, in cycle order."""

    def __init__(self):
        self.requests = []
        self.commits = {}

    def load_context(self, cycle, slot, context, values):
        for index, (offset, value) in enumerate(zip(STAGE_OFFSETS, values)):
            self.requests.append((cycle + STAGE_GAP * index, 1, slot, offset, value))
        commit_cycle = cycle + STAGE_GAP * len(STAGE_OFFSETS)
        self.requests.append((commit_cycle, 1, slot, regmap.DET_COMMIT, context))
        self.commits.setdefault(slot, []).append((commit_cycle, context, *values))
        return cycle + CONTEXT_SPAN


# The preamble end marks one step per sector. These input words carry it, at
# least 128 steps apart, so that each one leaves with its own decision.
FLAG_PRE = 0x8
PRE_STEPS = (150, 700)


def input_words(scenario, rng):
    """Detector input words: a per-track phase accumulator sets the steps."""
    words = []
    phase = [rng.random() for _ in range(FRAME_LEN)]
    history = {slot: [1, 0, 1] for slot in range(FRAME_LEN)}
    steps = [0] * FRAME_LEN
    for cycle in range(scenario.cycles):
        slot = cycle % FRAME_LEN
        if slot >= scenario.tracks_per_lane:
            words.append(Word(cycle, slot, False))
            continue
        plan = scenario.plans[slot]
        phase[slot] += plan.ratio
        if phase[slot] < 1.0:
            words.append(Word(cycle, slot, False))
            continue
        phase[slot] -= 1.0
        bits = history[slot]
        bits.insert(0, rng.getrandbits(1))
        del bits[3:]
        ideal = sum((2 * bit - 1) * tap for bit, tap in zip(bits, plan.target))
        sample = max(-128, min(127, round(ideal + rng.gauss(0.0, plan.noise))))
        flags = rng.getrandbits(3) if rng.random() < plan.flag_rate else 0
        steps[slot] += 1
        if steps[slot] in PRE_STEPS:
            flags |= FLAG_PRE
        words.append(Word(cycle, slot, True, sample, flags))
    return words


def restart_pulses(words, slot, first_cycle, offsets, ctrl):
    """One-cycle ENABLE pulses that restart a track while its job is in flight.

    A pulse lands one cycle after the track's slot, so the restart takes
    effect at the track's next slot. Offset f puts that slot 4f + 4 cycles
    after the slot that raised the job, which sweeps the restart across the
    job's wait, its reads and its retiming writes.
    """
    steps = [word.cycle for word in words if word.slot == slot and word.valid]
    changes = []
    run_start = first_cycle
    for offset in offsets:
        taken = [cycle for cycle in steps if cycle >= run_start]
        if len(taken) <= sova.JOB_SPAN:
            raise SystemExit(f"no room for a restart {offset} frames after a job")
        raise_cycle = taken[sova.JOB_SPAN - 1]
        pulse = raise_cycle + FRAME_LEN * offset + 1
        changes += [(pulse, ctrl & ~ENABLE), (pulse + 1, ctrl)]
        run_start = pulse + FRAME_LEN - 1
    return changes


def build(scenario, rng):
    tpl = scenario.tracks_per_lane
    registers = {slot: regmap.TrackRegisters(FIR_TAPS) for slot in range(FRAME_LEN)}
    bus = Bus()
    changes = []
    words = input_words(scenario, rng)

    def write(cycle, slot, offset, value):
        registers[slot].write(cycle, offset, value)
        changes.append((cycle, slot, REG_CODES[offset], value))

    # static configuration, then the predictor stores, then ENABLE
    bus_cycle = 40
    for slot, plan in enumerate(scenario.plans):
        write(8 + slot, slot, regmap.DET_CFG, det_cfg(plan.delta_shift))
        write(8 + slot, slot, regmap.DET_TARGET, det_target(plan.target))
        if not plan.euclid:
            for context in range(NUM_CTX):
                values = context_values(rng, plan.target, context)
                bus_cycle = bus.load_context(bus_cycle, slot, context, values)
    if bus_cycle >= scenario.enable_cycle:
        raise SystemExit(f"{scenario.name}: store loading runs past the enable cycle")
    for slot, plan in enumerate(scenario.plans):
        ctrl = ENABLE | (EUCLID if plan.euclid else 0)
        delay = plan.enable_delay if plan.enable_delay >= 0 else 3 * slot
        enable_cycle = scenario.enable_cycle + delay
        write(enable_cycle, slot, regmap.TRK_CTRL, ctrl)
        pulses = restart_pulses(words, slot, enable_cycle, plan.kill_offsets, ctrl)
        for cycle, value in plan.ctrl_changes + pulses:
            write(cycle, slot, regmap.TRK_CTRL, value)
    for slot, cycle in scenario.late_commits:
        for context in rng.sample(range(NUM_CTX), 3):
            values = context_values(rng, scenario.plans[slot].target, context)
            cycle = bus.load_context(cycle, slot, context, values)

    detector = sova.Detector(tpl, lambda slot: registers[slot],
                             lambda slot: bus.commits.get(slot, []))
    _, acs_words, sova_words = detector.run(words)
    restarts = {cycle for cycle, _ in detector.restarts}
    return words, acs_words, restarts, sova_words, sorted(changes), sorted(bus.requests)


def write_scenario(folder, scenario, rng):
    words, acs_words, restarts, sova_words, changes, requests = build(scenario, rng)
    folder.mkdir(parents=True, exist_ok=True)
    cycles = scenario.cycles

    with open(folder / "meta.txt", "w") as out:
        out.write(f"{scenario.name} {scenario.tracks_per_lane} {cycles} 0\n")

    with open(folder / "eq.txt", "w") as out:
        for word in words:
            out.write(f"{int(word.valid)} {word.slot} {word.value & 0xFF:02x} {word.flags:x}\n")

    # The ACS words before cycle ACS_LATENCY left the front half's stages in
    # reset, which set their restart bit.
    acs_by_cycle = {cycle: (slot, record) for cycle, slot, record in acs_words}
    with open(folder / "acs.txt", "w") as out:
        for cycle in range(cycles + sova.ACS_LATENCY):
            restart = int(cycle in restarts or cycle < sova.ACS_LATENCY)
            if cycle in acs_by_cycle:
                slot, record = acs_by_cycle[cycle]
                dec = sum(bit << state for state, bit in enumerate(record.decisions))
                delta = sum(value << (4 * state) for state, value in enumerate(record.deltas))
                out.write(f"1 {slot} {dec:04x} {delta:016x} {record.y & 0xFF:02x} "
                          f"{record.flags:x} {record.best:x} {restart}\n")
            else:
                out.write(f"0 {cycle % FRAME_LEN} 0000 {0:016x} 00 0 0 {restart}\n")

    with open(folder / "regs.txt", "w") as out:
        for cycle, slot, code, value in changes:
            out.write(f"{cycle} {slot} {code} {value:08x}\n")

    with open(folder / "ureg.txt", "w") as out:
        for cycle, write, slot, offset, value in requests:
            out.write(f"{cycle} {write} {slot} {offset:03x} {value:08x}\n")

    # one expected word per cycle; the track field is unchecked before the
    # first model word
    expected = {word.cycle: word for word in sova_words}
    decisions = 0
    with open(folder / "expect.txt", "w") as out:
        for cycle in range(cycles + OUT_LATENCY):
            word = expected.get(cycle)
            if word is None:
                out.write("0 x 0 0 00 0\n")
            elif word.valid:
                bit, rel, y = word.value
                out.write(f"1 {word.slot} {bit} {rel:x} {y & 0xFF:02x} {word.flags:x}\n")
                decisions += 1
            else:
                out.write(f"0 {word.slot} 0 0 00 0\n")
    return decisions


def write_random_acs(folder, name, tracks_per_lane, cycles, rng):
    """ACS words with random decisions, Δ and best states, for the back half.

    Random survivors keep competitors apart far longer than a real trellis
    does, so every step of the reliability window matters. The expected
    decisions come from the model's traceback and release rule. Every word
    before the first step, and every word of a slot without a track, carries
    the restart bit, as the front half sets it while a track is disabled.
    """
    first_step = 8 * FRAME_LEN
    ratios = [1.0, 0.7, 0.45, 0.26][:tracks_per_lane]
    phase = [rng.random() for _ in ratios]
    steps = {slot: [] for slot in range(tracks_per_lane)}
    acs_lines = []
    releases = {}
    for cycle in range(cycles):
        slot = cycle % FRAME_LEN
        taken = False
        if slot < tracks_per_lane and cycle >= first_step:
            phase[slot] += ratios[slot]
            taken = phase[slot] >= 1.0
        if not taken:
            restart = int(cycle < first_step or slot >= tracks_per_lane)
            acs_lines.append(f"0 {slot} 0000 {0:016x} 00 0 0 {restart}\n")
            continue
        phase[slot] -= 1.0
        weights = [1] * 8 + [2] * 7 + [30]
        record = sova.Step([rng.getrandbits(1) for _ in range(16)],
                           rng.choices(range(16), weights, k=16), rng.randrange(16),
                           rng.randrange(-128, 128),
                           rng.getrandbits(3) if rng.random() < 0.05 else 0)
        steps[slot].append(record)
        dec = sum(bit << state for state, bit in enumerate(record.decisions))
        delta = sum(value << (4 * state) for state, value in enumerate(record.deltas))
        acs_lines.append(f"1 {slot} {dec:04x} {delta:016x} {record.y & 0xFF:02x} "
                         f"{record.flags:x} {record.best:x} 0\n")
        step = len(steps[slot]) - 1
        if step >= sova.RELEASE:
            releases[cycle + sova.OUT_LATENCY] = (slot, step - sova.RELEASE)

    decided = {}
    for slot, records in steps.items():
        jobs = (len(records) - sova.JOB_SPAN) // sova.BLOCK + 1
        decided[slot] = []
        for job in range(max(0, jobs)):
            decided[slot].extend(sova.traceback_job(records, job))

    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "meta.txt", "w") as out:
        out.write(f"{name} {tracks_per_lane} {cycles} 1\n")
    with open(folder / "eq.txt", "w") as out:
        for cycle in range(cycles):
            out.write(f"0 {cycle % FRAME_LEN} 00 0\n")
    with open(folder / "acs.txt", "w") as out:
        out.writelines(acs_lines)
    (folder / "regs.txt").write_text("")
    (folder / "ureg.txt").write_text("")
    count = 0
    with open(folder / "expect.txt", "w") as out:
        for cycle in range(cycles):
            if cycle < sova.OUT_LATENCY:
                out.write("0 x 0 0 00 0\n")
            elif cycle in releases:
                slot, index = releases[cycle]
                bit, rel, y, flags = decided[slot][index]
                out.write(f"1 {slot} {bit} {rel:x} {y & 0xFF:02x} {flags:x}\n")
                count += 1
            else:
                out.write(f"0 {(cycle - sova.OUT_LATENCY) % FRAME_LEN} 0 0 00 0\n")
    return count


RANDOM_SCENARIOS = {"random4": 4, "random2": 2}
RANDOM_CYCLES = 12000


def run(name):
    """Writes scenario `name` into the folder given by --dir."""
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    folder = Path(args.dir)
    rng = random.Random(f"{name}/{args.seed}")
    if name in RANDOM_SCENARIOS:
        decisions = write_random_acs(folder, name, RANDOM_SCENARIOS[name], RANDOM_CYCLES, rng)
        print(f"{name}: ACS words only, {decisions} decisions expected")
        return
    scenario = {scenario.name: scenario for scenario in scenarios()}[name]
    decisions = write_scenario(folder, scenario, rng)
    print(f"{name}: {scenario.cycles} cycles, {decisions} decisions expected")
