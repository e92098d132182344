"""Detector: bit-exact ACS and traceback with reliabilities per the detector
chapters, and the floating-point detectors used for error rates."""

from dataclasses import dataclass

from . import regmap
from .bmu import NUM_BRANCH, Store, branch_metrics
from .fe import Word
from .fixed import field
from .floatdet import (ContextStatistics, branch_metric_table, detect,  # noqa: F401
                       train_statistics, viterbi)

NUM_STATES = 16
PM_W = 16
PM_MOD = 1 << PM_W
DELTA_MAX = 15
REL_MAX = 15
MERGE = 32
WINDOW = 16
BLOCK = 32
JOB_SPAN = MERGE + WINDOW + BLOCK
RELEASE = 104
BMU_LATENCY = 5
ACS_LATENCY = 8
OUT_LATENCY = 2


def signed_pm(value):
    value &= PM_MOD - 1
    return value - PM_MOD if value >> (PM_W - 1) else value


def acs_step(path, metrics, delta_shift):
    """One ACS step: returns (path metrics, decisions, deltas, best state)."""
    new_path = [0] * NUM_STATES
    decisions = [0] * NUM_STATES
    deltas = [0] * NUM_STATES
    for state in range(NUM_STATES):
        base = (state & 7) << 1
        cand0 = (path[base] + metrics[2 * state]) % PM_MOD
        cand1 = (path[base | 1] + metrics[2 * state + 1]) % PM_MOD
        difference = signed_pm(cand0 - cand1)
        decisions[state] = 1 if difference > 0 else 0
        new_path[state] = cand1 if decisions[state] else cand0
        deltas[state] = min(DELTA_MAX, abs(difference) >> delta_shift)
    relative = [signed_pm(value - new_path[0]) for value in new_path]
    best = relative.index(min(relative))
    return new_path, decisions, deltas, best


@dataclass
class Step:
    decisions: list
    deltas: list
    best: int
    y: int
    flags: int


def predecessor(state, decision):
    return ((state & 7) << 1) | decision


def traceback_job(steps, job):
    """Decisions 32n to 32n+31 of job n from the track's steps.

    steps[k] is the Step of step k. Returns a list of (bit, rel, y, flags)
    for j = 32n .. 32n+31.
    """
    low = BLOCK * job
    end = low + JOB_SPAN - 1
    path = {end: steps[end].best}
    for k in range(end, low, -1):
        state = path[k]
        path[k - 1] = predecessor(state, steps[k].decisions[state])
    rel = {j: REL_MAX for j in range(low, low + BLOCK)}
    for m in range(end - MERGE, low - 1, -1):
        state = path[m]
        delta = steps[m].deltas[state]
        if m - 1 < low:
            continue
        rival = predecessor(state, 1 - steps[m].decisions[state])
        i = m - 1
        while True:
            if i < low + BLOCK and (rival >> 3) != (path[i] >> 3):
                rel[i] = min(rel[i], delta)
            if i == max(low, m - WINDOW):
                break
            rival = predecessor(rival, steps[i].decisions[rival])
            i -= 1
    return [((path[j] >> 3) & 1, rel[j], steps[j].y, steps[j].flags)
            for j in range(low, low + BLOCK)]


class TrackDetector:
    """Step-level detector of one track run, from restart on."""

    def __init__(self):
        self.restart()

    def restart(self):
        self.path = [0] * NUM_STATES
        self.history = [0, 0]
        self.steps = []
        self.decisions = []

    def step(self, y, flags, store, target, det_cfg, euclid):
        """Take one step. Returns (metrics, Step, released decisions)."""
        metrics = branch_metrics(y, self.history[0], self.history[1], store, target,
                                 det_cfg, euclid)
        self.history = [y, self.history[0]]
        self.path, decisions, deltas, best = acs_step(self.path, metrics,
                                                      field(det_cfg, 0, 4))
        record = Step(decisions, deltas, best, y, flags)
        self.steps.append(record)
        k = len(self.steps) - 1
        if k >= JOB_SPAN - 1 and (k - (JOB_SPAN - 1)) % BLOCK == 0:
            self.decisions.extend(traceback_job(self.steps, (k - (JOB_SPAN - 1)) // BLOCK))
        released = None
        if k >= RELEASE:
            released = self.decisions[k - RELEASE]
        return metrics, record, released


def sova_track(y, flags, store, target, det_cfg, euclid=False):
    """Run one track from a restart: returns (metrics, steps, decisions).

    decisions[j] is (bit, rel, y, flags) of decision j, for every j that has
    left after the given steps (the last RELEASE steps carry none).
    """
    detector = TrackDetector()
    metrics = []
    released = []
    for sample, word_flags in zip(y, flags):
        bm, _, decision = detector.step(sample, word_flags, store, target, det_cfg, euclid)
        metrics.append(bm)
        if decision is not None:
            released.append(decision)
    return metrics, detector.steps, released


class Detector:
    """Cycle model of rft_sova for one lane.

    commits(slot) lists (cycle, context, p1, p2, add, weight, tb0, tb1) of
    DET_COMMIT requests on the unit register bus, and ctx_resets(slot) the
    cycles of the track's CTX_RESET pulses. A commit or reset in cycle t acts
    from the track's first word after t on, and a reset that meets a commit
    there is applied after it. After run(), restarts lists (cycle, slot) of
    every ACS word that carries the restart bit, valid or not.
    """

    def __init__(self, tracks_per_lane, track_regs, commits, ctx_resets=None):
        self.tracks_per_lane = tracks_per_lane
        self.track_regs = track_regs
        self.commits = commits
        self.ctx_resets = ctx_resets or (lambda slot: [])
        self.restarts = []

    def run(self, eq_words):
        stores = {slot: Store() for slot in range(4)}
        pending = {slot: sorted(self.commits(slot)) if slot < self.tracks_per_lane else []
                   for slot in range(4)}
        resets = {slot: sorted(self.ctx_resets(slot)) if slot < self.tracks_per_lane else []
                  for slot in range(4)}
        self.restarts = []
        tracks = {slot: TrackDetector() for slot in range(4)}
        bmu_words = []
        acs_words = []
        sova_words = []
        for word in eq_words:
            slot = word.slot
            cycle = word.cycle
            out_cycle = cycle + ACS_LATENCY + OUT_LATENCY
            if slot >= self.tracks_per_lane:
                self.restarts.append((cycle + ACS_LATENCY, slot))
                sova_words.append(Word(out_cycle, slot, False))
                continue
            regs = self.track_regs(slot)
            while pending[slot] and pending[slot][0][0] < cycle:
                stores[slot].commit(*pending[slot].pop(0)[1:])
            if resets[slot] and resets[slot][0] < cycle:
                while resets[slot] and resets[slot][0] < cycle:
                    resets[slot].pop(0)
                stores[slot].load_euclidean(regs.value(regmap.DET_CFG, cycle),
                                            regs.value(regmap.DET_TARGET, cycle))
            ctrl = regs.value(regmap.TRK_CTRL, cycle)
            if any(not (regs.value(regmap.TRK_CTRL, cycle - back) >> regmap.CTRL_ENABLE) & 1
                   for back in range(4)):
                tracks[slot].restart()
                self.restarts.append((cycle + ACS_LATENCY, slot))
            if not word.valid or not (ctrl >> regmap.CTRL_ENABLE) & 1:
                sova_words.append(Word(out_cycle, slot, False))
                continue
            euclid = bool((ctrl >> regmap.CTRL_EUCLID) & 1)
            metrics, record, released = tracks[slot].step(
                word.value, word.flags, stores[slot], regs.value(regmap.DET_TARGET, cycle),
                regs.value(regmap.DET_CFG, cycle), euclid)
            bmu_words.append((cycle + BMU_LATENCY, slot, metrics))
            acs_words.append((cycle + ACS_LATENCY, slot, record))
            if released is None:
                sova_words.append(Word(out_cycle, slot, False))
            else:
                bit, rel, y, flags = released
                sova_words.append(Word(out_cycle, slot, True, (bit, rel, y), flags))
        return bmu_words, acs_words, sova_words


__all__ = ["acs_step", "traceback_job", "sova_track", "TrackDetector", "Detector", "Step",
           "ContextStatistics", "branch_metric_table", "detect", "train_statistics",
           "viterbi", "NUM_BRANCH"]
