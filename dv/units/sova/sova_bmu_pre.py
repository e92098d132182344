#!/usr/bin/env python3
"""Stimulus and expected words of tb_sova_bmu, one folder per scenario.

Every expected branch metric, ACS word and register read-back comes from the
reference model (rftmodel.sova.Detector and rftmodel.bmu.Store).
"""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from rftmodel import regmap  # noqa: E402
from rftmodel.bmu import NUM_BRANCH, NUM_CTX, Store, quantize_context  # noqa: E402
from rftmodel.fe import Word  # noqa: E402
from rftmodel.sova import ACS_LATENCY, BMU_LATENCY, Detector  # noqa: E402

TRACKS = 4
FIR_TAPS = 10
BM_MAX = 4095
BUS_GAP = 6

R_STAGE = [0x200, 0x204, 0x208, 0x20C, 0x210, 0x214]
R_COMMIT = 0x218
R_CTX_BASE = 0x300
R_TB_BASE = 0x400
R_FOREIGN = 0x100
STAGE_MASK = [0xFF, 0xFF, 0xFF, 0xFF, 0x3FF, 0x3FF]

CTRL_ENABLE = 1 << regmap.CTRL_ENABLE
CTRL_EUCLID = 1 << regmap.CTRL_EUCLID
CTRL_CTX_RESET = 1 << regmap.CTRL_CTX_RESET


def det_cfg(delta_shift, wmant, wshift):
    return delta_shift | (wmant << 4) | (wshift << 8)


def det_target(t0, t1, t2):
    return (t0 & 0xFF) | ((t1 & 0xFF) << 8) | ((t2 & 0xFF) << 16)


def bipolar(bit):
    return 1 if bit else -1


class Scenario:
    """Register image timeline, unit-bus requests and eq words of one run."""

    def __init__(self, name, rng, cycles):
        self.name = name
        self.rng = rng
        self.cycles = cycles
        self.regs = {slot: regmap.TrackRegisters(FIR_TAPS) for slot in range(TRACKS)}
        self.image_writes = []
        self.bus = []
        self.commits = {slot: [] for slot in range(TRACKS)}
        self.stage = {slot: [0] * 6 for slot in range(TRACKS)}
        self.store = {slot: Store() for slot in range(TRACKS)}
        self.words = [None] * cycles
        self.bus_cycle = 8

    # register image seen by the detector from a cycle on
    def image(self, cycle, slot, offset, value):
        self.image_writes.append((cycle, slot, offset, value))

    def image_value(self, cycle, slot, offset):
        """The image of a register in a cycle, from the writes made so far."""
        value = regmap.TRACK_RESET[offset]
        for at, where, written, data in sorted(self.image_writes):
            if at <= cycle and where == slot and written == offset:
                value = data
        return value

    # TRK_CTRL.CTX_RESET pulse in the bus's next request slot, which the next
    # request follows after the reset has reached the store
    def ctx_reset(self, slot, ctrl, cycle=None):
        at = self.request_slot(cycle)
        self.image(at, slot, regmap.TRK_CTRL, ctrl | CTRL_CTX_RESET)
        self.store[slot].load_euclidean(self.image_value(at, slot, regmap.DET_CFG),
                                        self.image_value(at, slot, regmap.DET_TARGET))
        return at

    def request_slot(self, cycle=None):
        if cycle is None:
            cycle = self.bus_cycle
        if cycle < self.bus_cycle:
            raise ValueError(f"{self.name}: cycle {cycle} overlaps the previous bus request")
        self.bus_cycle = cycle + BUS_GAP
        return cycle

    # unit register bus, one request every BUS_GAP cycles
    def request(self, write, slot, addr, wdata=0, expect=None, cycle=None):
        cycle = self.request_slot(cycle)
        self.bus.append((cycle, int(write), slot, addr, wdata, expect))
        return cycle

    def stage_write(self, slot, index, value):
        value &= STAGE_MASK[index]
        self.request(True, slot, R_STAGE[index], value, "ack")
        self.stage[slot][index] = value

    def commit(self, slot, context, values, cycle=None):
        for index, value in enumerate(values):
            self.stage_write(slot, index, value)
        at = self.request(True, slot, R_COMMIT, context, "ack", cycle)
        self.commits[slot].append((at, context, *self.stage[slot]))
        self.store[slot].commit(context, *self.stage[slot])
        return at

    def read_stage(self, slot, index):
        self.request(False, slot, R_STAGE[index], 0, self.stage[slot][index])

    def read_ctx(self, slot, context, field):
        store = self.store[slot]
        values = [store.p1[context] & 0xFF, store.p2[context] & 0xFF, store.add[context],
                  store.weight[context]]
        self.request(False, slot, R_CTX_BASE + 16 * context + 4 * field, 0, values[field])

    def read_tb(self, slot, branch):
        self.request(False, slot, R_TB_BASE + 4 * branch, 0, self.store[slot].tb[branch] & 0x3FF)

    # eq words, one per cycle, slot = cycle mod 4
    def word(self, cycle, valid, y=0, flags=0):
        if cycle >= self.cycles:
            return
        self.words[cycle] = (int(valid), y & 0xFF, flags, y)

    def finish(self, with_resets=True):
        for cycle, slot, offset, value in sorted(self.image_writes):
            self.regs[slot].write(cycle, offset, value)
        eq_words = []
        for cycle in range(self.cycles):
            entry = self.words[cycle]
            slot = cycle % 4
            if entry is None or not entry[0]:
                eq_words.append(Word(cycle, slot, False))
                self.words[cycle] = (0, 0, 0, 0)
            else:
                eq_words.append(Word(cycle, slot, True, entry[3], entry[2]))
        def resets(slot):
            if not with_resets:
                return []
            return [cycle for cycle, _ in self.regs[slot].command_writes(regmap.CTRL_CTX_RESET)]

        detector = Detector(TRACKS, lambda slot: self.regs[slot], lambda slot: self.commits[slot],
                            resets)
        self.bmu_words, self.acs_words, _ = detector.run(eq_words)
        self.restarts = {cycle for cycle, _ in detector.restarts}
        return self

    def write(self, folder):
        folder.mkdir(parents=True, exist_ok=True)
        with open(folder / "stim.txt", "w") as out:
            out.write(f"{self.cycles}\n")
            for cycle, (valid, y, flags, _) in enumerate(self.words):
                out.write(f"{valid} {cycle % 4} {y} {flags}\n")
        with open(folder / "image.txt", "w") as out:
            out.write(f"{len(self.image_writes)}\n")
            for cycle, slot, offset, value in sorted(self.image_writes):
                out.write(f"{cycle} {slot} {offset:x} {value:x}\n")
        with open(folder / "bus.txt", "w") as out:
            out.write(f"{len(self.bus)}\n")
            for cycle, write, slot, addr, wdata, expect in self.bus:
                code = {"ack": -1, "none": -2}.get(expect, expect)
                out.write(f"{cycle} {write} {slot} {addr:x} {wdata:x} {code}\n")
        with open(folder / "exp_bmu.txt", "w") as out:
            out.write(f"{len(self.bmu_words)}\n")
            for cycle, slot, metrics in self.bmu_words:
                out.write(f"{cycle} {slot} " + " ".join(str(m) for m in metrics) + "\n")
        with open(folder / "exp_acs.txt", "w") as out:
            out.write(f"{len(self.acs_words)}\n")
            for cycle, slot, step in self.acs_words:
                dec = sum(bit << state for state, bit in enumerate(step.decisions))
                delta = sum(value << (4 * state) for state, value in enumerate(step.deltas))
                out.write(f"{cycle} {slot} {dec:x} {delta:x} {step.y & 0xFF} {step.flags} "
                          f"{step.best} {int(cycle in self.restarts)}\n")


def random_target(rng):
    amplitude = rng.randint(24, 40)
    g1 = rng.uniform(0.0, 1.0)
    g2 = rng.uniform(-0.4, 0.4)
    return (amplitude, round(amplitude * g1), round(amplitude * g2))


def channel(rng, target, count, sigma):
    """Equalized samples of random bits on a target, with Gaussian noise."""
    bits = [rng.getrandbits(1) for _ in range(count + 2)]
    samples = []
    for k in range(2, count + 2):
        ideal = (bipolar(bits[k]) * target[0] + bipolar(bits[k - 1]) * target[1]
                 + bipolar(bits[k - 2]) * target[2])
        samples.append(max(-128, min(127, round(ideal + rng.gauss(0.0, sigma)))))
    return samples


def statistics_store_values(rng, target):
    """Stage values of 16 contexts from plausible random statistics."""
    variances = [rng.uniform(12.0, 150.0) for _ in range(NUM_CTX)]
    reference = min(variances)
    contexts = []
    for context in range(NUM_CTX):
        contexts.append(quantize_context(rng.uniform(-0.6, 0.6), rng.uniform(-0.3, 0.3),
                                         rng.uniform(-3.0, 3.0), variances[context], reference,
                                         target, context))
    return contexts


def raw_store_values(rng):
    """Stage values of 16 contexts over the whole field ranges."""
    return [(rng.getrandbits(8), rng.getrandbits(8), rng.getrandbits(8), rng.getrandbits(8),
             rng.getrandbits(10), rng.getrandbits(10)) for _ in range(NUM_CTX)]


def schedule_words(scenario, slot, start, samples, rate, flag_rate=0.05):
    """Valid words of one track from cycle start on, at most one per frame."""
    rng = scenario.rng
    frame = (start + 3) // 4
    index = 0
    while index < len(samples):
        cycle = 4 * frame + slot
        if cycle >= scenario.cycles:
            break
        if rng.random() < rate:
            flags = rng.getrandbits(3) if rng.random() < flag_rate else 0
            scenario.word(cycle, True, samples[index], flags)
            index += 1
        frame += 1


def load_store(scenario, slot, contexts):
    for context, values in enumerate(contexts):
        scenario.commit(slot, context, values)


def traffic_start(scenario):
    return scenario.bus_cycle + 8


def scenario_predict(rng):
    """Predictor mode on four tracks at full rate, commits and reads under traffic."""
    sc = Scenario("predict", rng, 14000)
    targets = [random_target(rng) for _ in range(TRACKS)]
    for slot in range(TRACKS):
        sc.image(0, slot, regmap.TRK_CTRL, CTRL_ENABLE)
        sc.image(0, slot, regmap.DET_CFG, det_cfg(rng.randint(0, 6), 8, 5))
        sc.image(0, slot, regmap.DET_TARGET, det_target(*targets[slot]))
        load_store(sc, slot, statistics_store_values(rng, targets[slot]))
    start = traffic_start(sc)
    steps = (sc.cycles - start) // 4 - 4
    for slot in range(TRACKS):
        schedule_words(sc, slot, start, channel(rng, targets[slot], steps, rng.uniform(4, 12)), 1.0)

    # commits landing one cycle before, on and after a word of their track
    for offset in (-1, 0, 1, 2, 3):
        slot = rng.randrange(TRACKS)
        context = rng.randrange(NUM_CTX)
        values = statistics_store_values(rng, targets[slot])[context]
        for index, value in enumerate(values):
            sc.stage_write(slot, index, value)
        word_cycle = 4 * ((sc.bus_cycle + 3) // 4) + slot + 4
        at = sc.request(True, slot, R_COMMIT, context, "ack", word_cycle + offset)
        sc.commits[slot].append((at, context, *sc.stage[slot]))
        sc.store[slot].commit(context, *sc.stage[slot])

    # read-back and more commits under traffic
    while sc.bus_cycle < sc.cycles - 400:
        slot = rng.randrange(TRACKS)
        choice = rng.random()
        if choice < 0.3:
            sc.read_ctx(slot, rng.randrange(NUM_CTX), rng.randrange(4))
        elif choice < 0.6:
            sc.read_tb(slot, rng.randrange(NUM_BRANCH))
        elif choice < 0.7:
            sc.read_stage(slot, rng.randrange(6))
        else:
            context = rng.randrange(NUM_CTX)
            sc.commit(slot, context, statistics_store_values(rng, targets[slot])[context])
    return sc.finish()


def scenario_euclid(rng):
    """Euclidean mode on four tracks at mixed rates with varied weights and shifts."""
    sc = Scenario("euclid", rng, 12000)
    for slot in range(TRACKS):
        target = random_target(rng)
        sc.image(0, slot, regmap.TRK_CTRL, CTRL_ENABLE | CTRL_EUCLID)
        sc.image(0, slot, regmap.DET_CFG, det_cfg(rng.randint(0, 15), rng.randint(1, 15),
                                                  rng.randint(0, 8)))
        sc.image(0, slot, regmap.DET_TARGET, det_target(*target))
        rate = rng.uniform(0.24, 0.96)
        schedule_words(sc, slot, 20, channel(rng, target, 3000, rng.uniform(3, 14)), rate)

    # weight, shift and target changes between steps of a running track
    for _ in range(12):
        slot = rng.randrange(TRACKS)
        cycle = rng.randrange(200, sc.cycles - 200)
        if rng.random() < 0.5:
            sc.image(cycle, slot, regmap.DET_CFG, det_cfg(rng.randint(0, 15), rng.randint(1, 15),
                                                          rng.randint(0, 8)))
        else:
            sc.image(cycle, slot, regmap.DET_TARGET, det_target(*random_target(rng)))
    return sc.finish()


def scenario_mixed(rng):
    """Two predictor and two Euclidean tracks, raw field values, restarts and mode changes."""
    sc = Scenario("mixed", rng, 16000)
    ctrl = {}
    for slot in range(TRACKS):
        ctrl[slot] = CTRL_ENABLE | (CTRL_EUCLID if slot % 2 else 0)
        sc.image(0, slot, regmap.TRK_CTRL, ctrl[slot])
        sc.image(0, slot, regmap.DET_CFG, det_cfg(rng.randint(0, 15), rng.randint(0, 15),
                                                  rng.randint(0, 15)))
        sc.image(0, slot, regmap.DET_TARGET, rng.getrandbits(24))
        load_store(sc, slot, raw_store_values(rng))

    # writes to read-only and foreign offsets, stage read-back
    for slot in range(TRACKS):
        sc.request(True, slot, R_CTX_BASE + 16 * rng.randrange(NUM_CTX), 0xFF, "ack")
        sc.request(True, slot, R_TB_BASE + 4 * rng.randrange(NUM_BRANCH), 0x155, "ack")
        sc.request(False, slot, R_COMMIT, 0, 0)
        sc.request(False, slot, R_FOREIGN, 0, "none")
        sc.request(True, slot, R_FOREIGN + 4, 0x12, "none")
        for index in range(6):
            sc.read_stage(slot, index)
        for context in range(NUM_CTX):
            sc.read_ctx(slot, context, rng.randrange(4))
    start = traffic_start(sc)

    # samples over the whole range, so that every saturation is reached
    for slot in range(TRACKS):
        samples = [rng.randint(-128, 127) for _ in range(4000)]
        schedule_words(sc, slot, start, samples, rng.uniform(0.5, 1.0), flag_rate=0.2)

    # restarts: ENABLE low for one to six cycles, and for a long stretch
    for _ in range(10):
        slot = rng.randrange(TRACKS)
        cycle = rng.randrange(start + 100, sc.cycles - 100)
        length = rng.randint(1, 6)
        sc.image(cycle, slot, regmap.TRK_CTRL, ctrl[slot] & ~CTRL_ENABLE)
        sc.image(cycle + length, slot, regmap.TRK_CTRL, ctrl[slot])
    slot = rng.randrange(TRACKS)
    cycle = rng.randrange(start + 100, sc.cycles - 1000)
    sc.image(cycle, slot, regmap.TRK_CTRL, ctrl[slot] & ~CTRL_ENABLE)
    sc.image(cycle + 500, slot, regmap.TRK_CTRL, ctrl[slot])

    # mode changes of a running track
    for _ in range(6):
        slot = rng.randrange(TRACKS)
        cycle = rng.randrange(start + 100, sc.cycles - 100)
        ctrl[slot] ^= CTRL_EUCLID
        sc.image(cycle, slot, regmap.TRK_CTRL, ctrl[slot])

    # commits of raw values under traffic
    while sc.bus_cycle < sc.cycles - 400:
        slot = rng.randrange(TRACKS)
        if rng.random() < 0.5:
            sc.commit(slot, rng.randrange(NUM_CTX), raw_store_values(rng)[0])
        else:
            sc.read_tb(slot, rng.randrange(NUM_BRANCH))
    return sc.finish()


def scenario_maxmetric(rng):
    """Every branch metric at BM_MAX, so every path metric wraps and every ACS ties."""
    sc = Scenario("maxmetric", rng, 6000)
    for slot in range(TRACKS):
        euclid = slot >= 2
        sc.image(0, slot, regmap.TRK_CTRL, CTRL_ENABLE | (CTRL_EUCLID if euclid else 0))
        sc.image(0, slot, regmap.DET_CFG, det_cfg(rng.randint(0, 3), 15, 0))
        sc.image(0, slot, regmap.DET_TARGET, det_target(127, 127, 127))
        if not euclid:
            contexts = []
            for context in range(NUM_CTX):
                contexts.append((0, 0, 255, 0x0F, 0x1FF, 0x201))
            load_store(sc, slot, contexts)
    start = traffic_start(sc)
    for slot in range(TRACKS):
        if slot >= 2:
            samples = [rng.choice([-2, 0, 2]) for _ in range(1200)]
        else:
            samples = [rng.randint(-128, 127) for _ in range(1200)]
        schedule_words(sc, slot, start, samples, 1.0)
    sc.finish()
    for cycle, slot, metrics in sc.bmu_words:
        if any(metric != BM_MAX for metric in metrics):
            raise SystemExit(f"maxmetric: the model gives a metric below BM_MAX at cycle {cycle}")
    return sc


def scenario_ctxreset(rng):
    """Context resets under traffic, with read-back of the store.

    Tracks 0, 1 and 3 run on loaded predictor stores and track 2 in the
    Euclidean mode, all at full rate. Resets land on one track alone, on two
    tracks in one cycle, twice within one frame, at the write point of a
    commit of the same track (one pulse after and one before the commit
    request), and on the Euclidean track, which then leaves the Euclidean
    mode. Track 3 is never reset. Every branch metric and ACS word is
    compared with the model, and the model itself must give track 3 the same
    words without the resets, the other tracks the same words up to their
    first reset, and track 2 the same words as if it had stayed Euclidean.
    """
    sc = Scenario("ctxreset", rng, 12000)
    targets = [random_target(rng) for _ in range(TRACKS)]
    euclid_slot = 2
    ctrl = {}
    weights = {}
    for slot in range(TRACKS):
        ctrl[slot] = CTRL_ENABLE | (CTRL_EUCLID if slot == euclid_slot else 0)
        sc.image(0, slot, regmap.TRK_CTRL, ctrl[slot])
        weights[slot] = (rng.randint(8, 15), rng.randint(4, 6))
        sc.image(0, slot, regmap.DET_CFG, det_cfg(rng.randint(0, 6), *weights[slot]))
        sc.image(0, slot, regmap.DET_TARGET, det_target(*targets[slot]))
        if slot != euclid_slot:
            load_store(sc, slot, statistics_store_values(rng, targets[slot]))
    start = traffic_start(sc)
    steps = (sc.cycles - start) // 4 - 4
    for slot in range(TRACKS):
        schedule_words(sc, slot, start, channel(rng, targets[slot], steps, rng.uniform(4, 10)), 1.0)

    def pulse(cycle, slot):
        sc.image(cycle, slot, regmap.TRK_CTRL, ctrl[slot] | CTRL_CTX_RESET)
        sc.store[slot].load_euclidean(sc.image_value(cycle, slot, regmap.DET_CFG),
                                      sc.image_value(cycle, slot, regmap.DET_TARGET))

    def read_all(slot):
        for context in range(NUM_CTX):
            for field in range(4):
                sc.read_ctx(slot, context, field)
        for branch in range(NUM_BRANCH):
            sc.read_tb(slot, branch)

    def slot_cycle(slot, offset):
        """The first cycle from the bus's next request slot on that lies
        `offset` cycles after a cycle of the track's slot."""
        return 4 * ((sc.bus_cycle + 3) // 4) + slot + offset

    # one track alone, read back whole, then reloaded by commits
    sc.bus_cycle = start + 800
    sc.ctx_reset(1, ctrl[1])
    read_all(1)
    for context in rng.sample(range(NUM_CTX), 4):
        sc.commit(1, context, statistics_store_values(rng, targets[1])[context])
        sc.read_ctx(1, context, rng.randrange(4))

    # Two tracks in one cycle, which is track 1's own slot, so its reset
    # waits a frame, and a second pulse of track 0 that merges with its first.
    at = sc.ctx_reset(0, ctrl[0], slot_cycle(1, 0))
    pulse(at, 1)
    pulse(at + 2, 0)
    sc.read_ctx(0, rng.randrange(NUM_CTX), 3)
    sc.read_tb(1, rng.randrange(NUM_BRANCH))

    # a pulse one cycle after a commit request, at the same write point, so
    # the reset overwrites the commit
    context = rng.randrange(NUM_CTX)
    values = statistics_store_values(rng, targets[1])[context]
    for index, value in enumerate(values):
        sc.stage_write(1, index, value)
    at = sc.request(True, 1, R_COMMIT, context, "ack", slot_cycle(1, 0))
    sc.commits[1].append((at, context, *sc.stage[1]))
    sc.store[1].commit(context, *sc.stage[1])
    pulse(at + 1, 1)
    sc.read_ctx(1, context, rng.randrange(4))
    sc.read_tb(1, 2 * context)

    # a pulse one cycle before a commit request, at the same write point
    context = rng.randrange(NUM_CTX)
    values = statistics_store_values(rng, targets[0])[context]
    for index, value in enumerate(values):
        sc.stage_write(0, index, value)
    at = slot_cycle(0, 1)
    sc.commits[0].append((at + 1, context, *sc.stage[0]))
    sc.store[0].commit(context, *sc.stage[0])
    pulse(at, 0)
    sc.request(True, 0, R_COMMIT, context, "ack", at + 1)
    sc.read_ctx(0, context, 0)
    sc.read_tb(0, 2 * context + 1)

    # the Euclidean track gets Euclidean-equivalent parameters and leaves
    # the Euclidean mode
    at = sc.ctx_reset(euclid_slot, ctrl[euclid_slot])
    leave = at + 40
    sc.image(leave, euclid_slot, regmap.TRK_CTRL, ctrl[euclid_slot] & ~CTRL_EUCLID)
    ctrl[euclid_slot] &= ~CTRL_EUCLID
    read_all(euclid_slot)

    # a last reset of track 1 late in the run
    sc.bus_cycle = max(sc.bus_cycle, sc.cycles - 2000)
    sc.ctx_reset(1, ctrl[1])
    sc.read_ctx(1, rng.randrange(NUM_CTX), 1)
    sc.finish()

    def rerun(image_writes, with_resets):
        other = Scenario("ctxreset", rng, sc.cycles)
        other.commits = sc.commits
        other.words = list(sc.words)
        other.image_writes = image_writes
        return other.finish(with_resets)

    first_reset = {slot: min(cycle for cycle, _ in sc.regs[slot].command_writes(
        regmap.CTRL_CTX_RESET)) for slot in range(TRACKS) if slot != 3}
    without = rerun(list(sc.image_writes), False)
    for name, latency, mine, theirs in (
            ("bmu", BMU_LATENCY, sc.bmu_words, without.bmu_words),
            ("acs", ACS_LATENCY, sc.acs_words, without.acs_words)):
        for slot in range(TRACKS):
            limit = first_reset.get(slot, sc.cycles) + latency
            here = [word for word in mine if word[1] == slot and word[0] <= limit]
            there = [word for word in theirs if word[1] == slot and word[0] <= limit]
            if here != there:
                raise SystemExit(f"ctxreset: the model's {name} words of track {slot} change "
                                 "before the track's first reset")
            if slot in (0, 1) and mine == theirs:
                raise SystemExit(f"ctxreset: the resets of track {slot} change no {name} word")
    euclidean = rerun([write for write in sc.image_writes
                       if (write[0], write[1]) != (leave, euclid_slot)], True)
    # Once the track leaves the Euclidean mode, its reset contexts give the
    # Euclidean metrics plus ADD_E, up to the saturation at BM_MAX. The
    # weight of this test is random, so ADD_E is rarely the usual 111.
    add_e = chapter_add_e(*weights[euclid_slot])
    mine = [word for word in sc.bmu_words if word[1] == euclid_slot]
    theirs = [word for word in euclidean.bmu_words if word[1] == euclid_slot]
    if [word[:2] for word in mine] != [word[:2] for word in theirs]:
        raise SystemExit("ctxreset: Euclidean-equivalent parameters change the steps")
    offsets = []
    for (cycle, _, got), (_, _, want) in zip(mine, theirs):
        offset = 0 if list(got) == list(want) else add_e
        if list(got) != [min(BM_MAX, w + offset) for w in want]:
            raise SystemExit(f"ctxreset: the metrics of track {euclid_slot} in cycle {cycle} are "
                             f"neither the Euclidean ones nor those plus ADD_E = {add_e}")
        offsets.append(offset)
    if add_e not in offsets or offsets != sorted(offsets):
        raise SystemExit(f"ctxreset: track {euclid_slot} does not move to ADD_E = {add_e} once "
                         "it leaves the Euclidean mode")
    return sc


def chapter_add_e(mantissa, shift):
    """ADD_E as the detector chapter writes it, apart from the model."""
    if mantissa == 0:
        return 0
    lne = round(128 * math.log(2) * (8 + shift))
    lnm = round(128 * math.log(mantissa))
    return min(255, max(0, (lne - lnm + 4) // 8))


SCENARIOS = {
    "predict": scenario_predict,
    "euclid": scenario_euclid,
    "mixed": scenario_mixed,
    "maxmetric": scenario_maxmetric,
    "ctxreset": scenario_ctxreset,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", nargs="*", default=list(SCENARIOS))
    args = parser.parse_args()
    folder = Path(args.dir)
    for name in args.only:
        rng = random.Random(f"{args.seed}:{name}")
        scenario = SCENARIOS[name](rng)
        scenario.write(folder / name)
        print(f"{name}: {scenario.cycles} cycles, {len(scenario.bmu_words)} steps, "
              f"{len(scenario.bus)} bus requests, {sum(len(c) for c in scenario.commits.values())} "
              "commits")
    return 0


if __name__ == "__main__":
    sys.exit(main())
