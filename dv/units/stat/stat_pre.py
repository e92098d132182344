#!/usr/bin/env python3
"""Stimulus of tb_stat, one folder per scenario: register images and one
decision word per cycle. The testbench picks its folder with +scenario."""

import argparse
import json
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

FRAME = 4
TRAIN_SEED = 0x7F


def stat_cfg(ctx_en, tgt_en, k, mu, min_count):
    return int(ctx_en) | int(tgt_en) << 1 | k << 4 | mu << 8 | min_count << 12


def det_target(t0, t1, t2):
    return (t0 & 0xFF) | (t1 & 0xFF) << 8 | (t2 & 0xFF) << 16


def train_bits():
    """Training burst: x^7 + x^6 + 1 from all ones."""
    lfsr = TRAIN_SEED
    while True:
        out = lfsr >> 6 & 1
        lfsr = ((lfsr << 1) & 0x7F) | ((lfsr >> 6 & 1) ^ (lfsr >> 5 & 1))
        yield out


class Channel:
    """Bits, target and data-dependent coloured noise of one track."""

    def __init__(self, rng, amp, g1, g2, sigma, color, quiet=False, ar=None):
        self.rng = rng
        self.taps = (amp, amp * g1, amp * g2)
        self.sigma = sigma
        self.color = color
        self.quiet = quiet
        self.ar = ar
        self.bits = [0, 0, 0]
        self.white = 0.0
        self.past = [0.0, 0.0]

    def sample(self, bit):
        a = [1 if b else -1 for b in [bit] + self.bits[:2]]
        clean = sum(tap * value for tap, value in zip(self.taps, a))
        transition = bit != self.bits[0]
        white = self.rng.gauss(0.0, 1.0)
        coloured = white + self.color * self.white
        if self.ar:
            # strongly predictable noise, whose taps on scaled residuals pass 2
            coloured = white + self.ar[0] * self.past[0] + self.ar[1] * self.past[1]
            self.past = [coloured, self.past[0]]
        noise = self.sigma * (1.5 if transition else 1.0) * coloured
        self.white = white
        self.bits = [bit] + self.bits[:2]
        if self.quiet:
            noise = 0.0
        return max(-128, min(127, round(clean + noise)))


# Words of a track before its first training word adapt nothing, so every
# scenario starts each track with a training burst. The decision-directed
# scenarios take a short one.
SHORT_TRAIN = 32

# Per-track word plans of stat_pretrain, in words. After the plan a track
# carries data. A reset step puts a context reset between the track's words
# ("reset") or in the cycle of its next word ("reset_here").
PRETRAIN_PLAN = (
    # lead-in silence and a preamble tone, then a burst whose first words are held
    (("silence", 300), ("tone", 700), ("train_held", 6), ("train", 250)),
    # a reset in the cycle of a data word, then a burst of only two words
    (("lead", 1500), ("train", 256), ("data", 2500), ("reset_here", 0), ("data", 1500), ("train", 2)),
    # a reset between words, a later burst with a reset in the cycle of its
    # third word, and a last reset with no burst after it
    (("lead", 1000), ("train", 256), ("data", 2000), ("reset", 0), ("data", 800), ("train", 2),
     ("reset_here", 0), ("train", 126), ("data", 2500), ("reset", 0)),
    # every training word held, so the track never arms
    (("lead", 1200), ("train_held", 256), ("data", 3000), ("train_held", 256)),
)
TONE = (1, 1, 0, 0)
SILENCE_SIGMA = 1.5

SCENARIOS = {
    # name: cycles, per-track settings
    "empty_start": dict(cycles=6000, k=10, mu=10, min_count=4, train=256, ctx=True, tgt=False),
    "forget_k4": dict(cycles=24000, k=4, mu=10, min_count=8, train=SHORT_TRAIN, ctx=True, tgt=False, freeze=0.01,
                      hold=0.01),
    "forget_k10": dict(cycles=24000, k=10, mu=10, min_count=8, train=SHORT_TRAIN, ctx=True, tgt=False, freeze=0.01,
                       disabled=(3,)),
    "singular": dict(cycles=4000, k=6, mu=10, min_count=4, train=SHORT_TRAIN, ctx=True, tgt=False, quiet=(0, 1)),
    "solve": dict(cycles=32000, k=6, mu=10, min_count=16, train=SHORT_TRAIN, ctx=True, tgt=False, small=True),
    "target": dict(cycles=40000, k=6, mu=9, min_count=8, train=256, ctx=True, tgt=True, drift=True),
    # a reset track learns again from a burst right after the reset
    "ctx_reset": dict(cycles=20000, k=6, mu=10, min_count=8, train=SHORT_TRAIN, retrain=SHORT_TRAIN, ctx=True,
                      tgt=False, resets=True),
    # scaled numerators that need an exponent above 0 for taps that fit, with
    # prediction gains up to about 120 and up to about 20
    "clip": dict(cycles=24000, k=6, mu=10, min_count=16, train=SHORT_TRAIN, ctx=True, tgt=False, ar=(1.8, -0.9)),
    "clip_mild": dict(cycles=24000, k=6, mu=10, min_count=16, train=SHORT_TRAIN, ctx=True, tgt=False,
                      ar=(1.4, -0.6)),
    "off": dict(cycles=4000, k=6, mu=10, min_count=8, train=SHORT_TRAIN, ctx=False, tgt=False),
    # few solves, so that the refreshed contexts mostly hold the reset taps of zero
    "target_race": dict(cycles=9000, k=6, mu=9, min_count=63, train=256, ctx=True, tgt=True, drift=True,
                        race=True),
    # TGT_MU 0, 8, 10 and 11, one per track, which the engine must take as 12.
    # At 2^-12 the target needs about 40 intervals of 256 words to come within
    # 1.5 of the channel's, hence the long run.
    "target_low_mu": dict(cycles=48000, k=6, mu=(0, 8, 10, 11), min_count=8, train=256, ctx=True, tgt=True,
                          drift=True),
    # TGT_MU 0, 8 and 11 taken as K + 4 = 12, and 13 kept
    "target_low_mu_k8": dict(cycles=40000, k=8, mu=(0, 8, 11, 13), min_count=8, train=256, ctx=True, tgt=True,
                             drift=True),
    # TGT_MU 10, 12 and 13 taken as 14, and 15 kept
    "target_low_mu_k10": dict(cycles=60000, k=10, mu=(10, 12, 13, 15), min_count=8, train=256, ctx=True,
                              tgt=True, drift=True),
    # Long runs before the first training word, which would solve contexts if
    # they counted, context resets in data with and without a later burst,
    # and a track whose training words are all held
    "pretrain": dict(cycles=44000, k=6, mu=10, min_count=4, train=0, ctx=True, tgt=True, drift=True,
                     plan=PRETRAIN_PLAN),
}

# Each scenario's random stream follows from its place here. New scenarios
# go at the end, so that the others keep their stimulus.
SEED_ORDER = ("ctx_reset", "empty_start", "forget_k10", "forget_k4", "off", "singular", "solve", "target",
              "target_race", "clip", "clip_mild", "target_low_mu", "target_low_mu_k8", "target_low_mu_k10",
              "pretrain")

# where a register commit lands against a refresh read in cycle r, and whether it keeps the taps
RACE_CASES = (("before", -4, True), ("at_read", 0, True), ("at_read", 0, False), ("between", 4, True),
              ("between", 4, False), ("at_write", 8, True), ("at_write", 8, False))
STAGE_WRITES = 6
COMMIT_ACK = 9


def race_commits(rng, regs, words, resets, tracks):
    """Register commits of tracks 1 to 3 placed around the refresh reads of the model."""
    from stat_model import Config, Engine

    configs = [Config(*reg) for reg in regs]
    model = Engine(configs, words, resets, tracks).run(len(words))
    reads = [(cycle, trk, ctx) for cycle, trk, kind, ctx, _ in model.jobs if kind == 1 and trk != 0]
    commits, last = [], -100
    for index, (cycle, trk, ctx) in enumerate(reads):
        name, offset, keep = RACE_CASES[index % len(RACE_CASES)]
        request = cycle + offset - 2
        # The lane registers wait for the store's acknowledge, which a commit
        # behind an engine write gives up to nine cycles after its request.
        if request - STAGE_WRITES <= last + COMMIT_ACK:
            continue
        last = request
        taps = (0, 0) if keep else (rng.randint(1, 40), -rng.randint(1, 40))
        values = [taps[0], taps[1], rng.randint(0, 255), rng.randint(0, 255), rng.randint(-300, 300),
                  rng.randint(-300, 300)]
        commits.append((request, trk, ctx, values))
    return commits


def write_scenario(out, name, seed):
    spec = SCENARIOS[name]
    rng = random.Random(seed * 7919 + SEED_ORDER.index(name))
    out.mkdir(parents=True, exist_ok=True)
    tracks = FRAME

    regs = []
    channels = []
    for trk in range(tracks):
        if spec.get("small"):
            amp, g1, g2, reg = 16, 0.375, -0.125, (16, 6, -2)
        elif spec.get("drift"):
            amp, g1, g2, reg = 32, 0.5, 0.1, (32, 8, 0)
        else:
            amp, g1, g2 = 32, 0.25 + 0.05 * trk, -0.0625 * trk
            reg = (32, round(32 * g1), round(32 * g2))
        quiet = trk in spec.get("quiet", ())
        sigma = 2.0 + trk
        channels.append(Channel(rng, amp, g1, g2, sigma, 0.6 if spec.get("small") else 0.3 * (trk % 2), quiet,
                                spec.get("ar")))
        ctrl = 0 if trk in spec.get("disabled", ()) else 1
        mu = spec["mu"][trk] if isinstance(spec["mu"], tuple) else spec["mu"]
        cfg = stat_cfg(spec["ctx"], spec["tgt"], spec["k"], mu, spec["min_count"])
        det_cfg = 2 | 8 << 4 | 5 << 8
        regs.append((ctrl, det_target(*reg), cfg, det_cfg))

    words = [0] * spec["cycles"]
    resets = [0] * spec["cycles"]
    if spec.get("resets"):
        # track 1 under traffic, twice, and track 3 once in the middle of a solve
        for cycle, trk in ((5003, 1), (11017, 1), (15206, 3)):
            if trk < tracks:
                resets[cycle] |= 1 << trk
    plans = [[list(step) for step in spec["plan"][trk]] if "plan" in spec else [] for trk in range(tracks)]
    retrain = [0] * tracks
    trainers = [train_bits() for _ in range(tracks)]
    made = [0] * tracks
    for cycle in range(spec["cycles"]):
        for trk in range(tracks):
            if resets[cycle] >> trk & 1:
                retrain[trk] = spec.get("retrain", 0)
        trk = cycle % FRAME
        if trk >= tracks or rng.random() < 0.04:
            continue

        # kind of the word, from the plan or the scenario's bursts
        plan = plans[trk]
        while plan and plan[0][1] == 0:
            if plan[0][0] == "reset":
                resets[cycle - 2] |= 1 << trk
            elif plan[0][0] == "reset_here":
                resets[cycle] |= 1 << trk
            plan.pop(0)
        if plan:
            kind = plan[0][0]
            plan[0][1] -= 1
        elif made[trk] < spec["train"] or retrain[trk] > 0:
            kind = "train"
            retrain[trk] = max(0, retrain[trk] - 1)
        else:
            kind = "data"
        train = kind in ("train", "train_held")

        if train:
            bit = next(trainers[trk])
        elif kind == "tone":
            bit = TONE[made[trk] % len(TONE)]
        else:
            bit = rng.randrange(2)
        if kind == "silence":
            y = max(-128, min(127, round(rng.gauss(0.0, SILENCE_SIGMA))))
        else:
            y = channels[trk].sample(bit)
        shown = rng.randrange(2) if train else bit
        freeze = rng.random() < spec.get("freeze", 0.0)
        hold = rng.random() < spec.get("hold", 0.0) or kind == "train_held"
        words[cycle] = (1 | trk << 1 | shown << 3 | freeze << 4 | train << 5 | bit << 6 | hold << 7
                        | (y & 0xFF) << 8)
        made[trk] += 1

    commits = race_commits(rng, regs, words, resets, tracks) if spec.get("race") else []
    with open(out / "commits.txt", "w") as handle:
        handle.write(f"{len(commits)}\n")
        for request, trk, ctx, values in commits:
            handle.write(f"{request} {trk} " + " ".join(str(value) for value in values) + f" {ctx}\n")

    (out / "regs.txt").write_text("".join(f"{c:08x} {t:08x} {s:08x} {d:08x}\n" for c, t, s, d in regs))
    with open(out / "stim.txt", "w") as handle:
        handle.write(f"{spec['cycles']}\n")
        for word, reset in zip(words, resets):
            handle.write(f"{word:08x} {reset:08x}\n")
    (out / "scenario.json").write_text(json.dumps({"name": name, "spec": spec}))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    for name in sorted(SCENARIOS):
        write_scenario(Path(args.dir) / name, name, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
