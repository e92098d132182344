#!/usr/bin/env python3
"""Compares the records of tb_stat with the statistics engine model.

Moments, counts, solver starts, target commits and refreshes must match
exactly. A solve must match the chapter's integer solve of the model's own
moments exactly, and a floating-point solve of them within the tolerances of
doc/units/stat.rst.
"""

import argparse
import json
import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from stat_model import Config, Engine, pack_moments  # noqa: E402

DRAIN = 40
TAP_TOL = 2
ADD_TOL = 1
TB_TOL = 2
WEIGHT_TOL = 1 / 8
ADD_FLOOR_VAR = 0.25
# The error of the variance grows with the prediction gain g = C00/sigma^2,
# by g/16 in ADD and g/256 in the weight.
GAIN_TOL = 1 / 16
RHO2_BORDER = (0.97, 0.995)
TAP_BORDER = 3
MAX_REPORTS = 12

# least number of each record a scenario must show, so that no check is empty
MINIMUM = {
    "empty_start": {"W": 1000, "J": 50, "P": 50},
    "forget_k4": {"W": 5000, "J": 200, "P": 200},
    "forget_k10": {"W": 5000, "J": 200, "P": 200},
    "singular": {"W": 500, "J": 50, "P": 20, "E": 20},
    "solve": {"W": 5000, "J": 200, "P": 200},
    "target": {"W": 5000, "J": 200, "P": 200, "T": 8, "refresh": 32},
    "ctx_reset": {"W": 5000, "J": 200, "P": 200},
    "clip": {"W": 5000, "J": 200, "P": 200, "widened": 10},
    "clip_mild": {"W": 5000, "J": 200, "P": 200, "widened": 10},
    "off": {},
    "target_race": {"W": 1000, "J": 50, "P": 32, "T": 2, "refresh": 32, "race_moved": 2, "race_kept": 2,
                    "race_after": 2},
    "target_low_mu": {"W": 5000, "J": 200, "P": 200, "T": 4, "refresh": 32},
    "target_low_mu_k8": {"W": 5000, "J": 200, "P": 200, "T": 16, "T_per_track": 4, "refresh": 32},
    "target_low_mu_k10": {"W": 5000, "J": 200, "P": 200, "T": 16, "T_per_track": 3, "refresh": 32},
    "pretrain": {"W": 5000, "J": 200, "P": 200, "T": 8, "refresh": 32, "unarmed": 15000, "rearmed": 2},
}

# the track of stat_pretrain whose training words are all held
NEVER_ARMED = 3
# cycles from a word to its memory write, and from a wrap word to its commit
UPDATE_WRITE = 5
COMMIT_SHOW = 4
# words of a track from the one that arms it to the first that may adapt
FILL_WORDS = 5
TARGET_PERIOD = 256

# Target of the drifted channel of stat_pre.py, (A*g1, A*g2) = (16, 3.2), and
# how far the last commit of each track may lie from it
DRIFT_TAPS = (16.0, 3.2)
DRIFT_TOL = 1.5


def read_dump(path):
    records = {"W": [], "J": [], "P": [], "E": [], "T": []}
    tracks, ended = None, False
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "TRACKS":
            tracks = int(words[1])
        elif words[0] == "END":
            ended = True
        elif words[0] == "W":
            records["W"].append((int(words[1]), int(words[2]), int(words[3]), int(words[4]), int(words[5], 16)))
        elif words[0] == "J":
            records["J"].append((int(words[1]), int(words[2]), int(words[3]), int(words[4]), int(words[5], 16)))
        elif words[0] == "P":
            records["P"].append(tuple(int(word) for word in words[1:]))
        elif words[0] == "E":
            records["E"].append((int(words[1]), int(words[2]), int(words[3], 16)))
        elif words[0] == "T":
            records["T"].append((int(words[1]), int(words[2]), int(words[3], 16)))
        else:
            raise ValueError(f"unknown record '{line}'")
    if tracks is None or not ended:
        raise ValueError("dump is incomplete")
    return tracks, records


def signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


def weight_value(weight):
    return (weight & 15) / 2 ** (weight >> 4)


def check_solve(solved, written):
    """Reasons why a written context is not the float solve, empty if it is."""
    _, _, _, p1, p2, add, weight, tb0, tb1 = written
    reasons = []
    for name, got, want in (("P1", p1, solved["P1"]), ("P2", p2, solved["P2"])):
        want = min(127, max(-128, want))
        if abs(got - want) > TAP_TOL:
            reasons.append(f"{name} {got} for {want:.2f}")
    want_add = min(255.0, max(0.0, solved["ADD"]))
    floor_add = 16 * math.log(16 * ADD_FLOOR_VAR)
    if want_add < floor_add:
        if add > floor_add + ADD_TOL:
            reasons.append(f"ADD {add} for {want_add:.2f}, below the floor {floor_add:.2f}")
    elif abs(add - want_add) > ADD_TOL + solved["gain"] * GAIN_TOL:
        reasons.append(f"ADD {add} for {want_add:.2f} (prediction gain {solved['gain']:.1f})")
    want_weight = min(15.0, solved["weight"])
    if abs(weight_value(weight) - want_weight) > (WEIGHT_TOL + solved["gain"] * GAIN_TOL / 16) * want_weight:
        reasons.append(f"weight {weight_value(weight):.4f} for {want_weight:.4f}")
    for name, got, want in (("TB0", tb0, solved["TB"][0]), ("TB1", tb1, solved["TB"][1])):
        want = min(511, max(-512, want))
        if abs(got - want) > TB_TOL:
            reasons.append(f"{name} {got} for {want:.2f}")
    return reasons


def unarmed_problems(model, configs, stim, resets, records, tracks):
    """Records of the RTL in a track's unarmed spans, found from the model's
    arming points and the stimulus alone.

    A span starts at cycle 0 and at each context reset of the track, and ends
    at the fifth word from the model's next arming word, the first that may
    adapt. No memory write may come from a word of a span and no solve may
    start in it. No target commit may show in it either, except, after a
    reset, at the wrap within the track's next 256 words, which can still
    commit the moves of the words before the reset. Returns (problems,
    words in spans, spans after a reset that a new burst ended).
    """
    problems = []
    unarmed = rearmed = 0
    for trk in range(tracks):
        if not configs[trk].enable:
            continue
        word_cycles = [cycle for cycle, word in enumerate(stim) if word & 1 and word >> 1 & 3 == trk]
        arms = sorted(cycle for cycle, track in model.arms if track == trk)
        starts = [0] + [cycle for cycle, mask in enumerate(resets) if mask >> trk & 1]
        spans = []
        for index, start in enumerate(starts):
            stop = starts[index + 1] if index + 1 < len(starts) else math.inf
            ready = stop
            arm = next((cycle for cycle in arms if start <= cycle < stop), None)
            if arm is not None:
                later = [cycle for cycle in word_cycles if cycle >= arm]
                if len(later) >= FILL_WORDS and later[FILL_WORDS - 1] < stop:
                    ready = later[FILL_WORDS - 1]
                    if index > 0:
                        rearmed += 1
            settled = -1
            if index > 0:
                after = [cycle for cycle in word_cycles if cycle >= start]
                settled = after[TARGET_PERIOD - 1] + COMMIT_SHOW if len(after) >= TARGET_PERIOD else math.inf
            spans.append((start, ready, settled))
            unarmed += sum(1 for cycle in word_cycles if start <= cycle < ready)

        def span_of(cycle):
            return max((span for span in spans if span[0] <= cycle), default=spans[0])

        for cycle, track, ctx, _, _ in records["W"]:
            start, ready, _ = span_of(cycle)
            if track == trk and cycle - UPDATE_WRITE < ready:
                problems.append(f"track {trk}: memory write of context {ctx} in cycle {cycle}, from a word "
                                f"before the track may adapt again in cycle {ready} (span from {start})")
        for cycle, track, kind, ctx, _ in records["J"]:
            start, ready, _ = span_of(cycle)
            if track == trk and kind == 0 and cycle < ready + UPDATE_WRITE + 1:
                problems.append(f"track {trk}: solve of context {ctx} starts in cycle {cycle}, before any "
                                f"update of the span from {start}")
        for cycle, track, value in records["T"]:
            if track != trk or cycle == 0:
                continue
            start, ready, settled = span_of(cycle - COMMIT_SHOW)
            if settled < cycle < ready + COMMIT_SHOW:
                problems.append(f"track {trk}: target {value:06x} committed in cycle {cycle}, while the track "
                                f"adapts nothing (span from {start})")
    return problems, unarmed, rearmed


def compare(folder):
    scenario = json.loads((folder / "scenario.json").read_text())["name"]
    tracks, records = read_dump(folder / "dump.txt")
    lines = (folder / "regs.txt").read_text().split("\n")
    configs = [Config(*(int(word, 16) for word in lines[trk].split())) for trk in range(tracks)]
    stim_lines = (folder / "stim.txt").read_text().split("\n")
    cycles = int(stim_lines[0])
    stim, resets = [], []
    for line in stim_lines[1 : cycles + 1]:
        word, reset = line.split()
        stim.append(int(word, 16))
        resets.append(int(reset, 16))
    stim += [0] * DRAIN
    resets += [0] * DRAIN

    # the testbench also records the cycle after the last one the model runs
    for key in records:
        records[key] = [rec for rec in records[key] if rec[0] < cycles + DRAIN]
    written = {(rec[0], rec[1]): list(rec[3:]) for rec in records["P"]}
    commits = []
    commit_file = folder / "commits.txt"
    if commit_file.exists():
        commit_lines = commit_file.read_text().split("\n")
        for line in commit_lines[1 : int(commit_lines[0]) + 1]:
            words = [int(word) for word in line.split()]
            commits.append((words[0], words[1], words[8], words[2:8]))
    model = Engine(configs, stim, resets, tracks, commits).run(cycles + DRAIN, written)
    errors = []

    # moments and counts, bit for bit
    if model.writes != records["W"]:
        for index, (want, got) in enumerate(zip(model.writes, records["W"])):
            if want != got:
                errors.append(f"memory write {index}: model {want[:4]}, RTL {got[:4]}")
                break
        if len(model.writes) != len(records["W"]):
            errors.append(f"memory writes: model {len(model.writes)}, RTL {len(records['W'])}")

    # solver starts
    want_jobs = [(c, t, r, x) for c, t, r, x, _ in model.jobs]
    got_jobs = [(c, t, r, x) for c, t, r, x, _ in records["J"]]
    if want_jobs != got_jobs:
        for want, got in zip(want_jobs, got_jobs):
            if want != got:
                errors.append(f"solver start: model {want}, RTL {got}")
                break
        errors.append(f"solver starts: model {len(want_jobs)}, RTL {len(got_jobs)}")
    else:
        for want, got in zip(model.jobs, records["J"]):
            if want[2] == 0 and want[4] != got[4]:
                errors.append(f"solver start {want[:4]}: pending moments differ")
                break

    # store writes and singular events
    got_writes = {(rec[0], rec[1]): rec for rec in records["P"]}
    got_events = {(rec[0], rec[1]): rec for rec in records["E"]}
    used_writes, used_events = set(), set()
    solves = refreshes = singulars = clipped_fit = widened = exact_checked = 0
    for result in model.results:
        key = (result["cycle"], result["track"])
        write = got_writes.get(key)
        event = got_events.get(key)
        if write is not None and write[2] != result["ctx"]:
            errors.append(f"store write {key}: context {write[2]}, model {result['ctx']}")
            continue
        if result["kind"] == "refresh":
            refreshes += 1
            used_writes.add(key)
            if write is None or list(write[3:]) != result["values"]:
                errors.append(f"refresh {key} ctx {result['ctx']}: RTL {write}, model {result['values']}")
            continue
        solved = result["solve"]
        exact = result["exact"]
        exact_checked += 1
        if exact["singular"] and write is not None:
            errors.append(f"solve {key} ctx {result['ctx']}: integer solve singular ({exact['why']}), RTL wrote")
        elif not exact["singular"] and (write is None or list(write[3:]) != exact["values"]):
            errors.append(f"solve {key} ctx {result['ctx']}: RTL {None if write is None else list(write[3:])}, "
                          f"integer solve {exact['values']}")
        if not exact["singular"] and write is not None and max(exact["shifts"]) > 0:
            widened += 1
        border = RHO2_BORDER[0] <= solved["rho2"] <= RHO2_BORDER[1] or abs(solved["margin"]) < TAP_BORDER
        if solved.get("clipped"):
            # the integer rule is exact, so there is no border
            border = False
            if all(-128 <= round(solved[tap]) <= 127 for tap in ("P1", "P2")):
                clipped_fit += 1
        if solved["singular"]:
            singulars += 1
            if write is not None and not border:
                why = "a numerator clips" if solved.get("clipped") else f"rho2 {solved['rho2']:.4f}"
                errors.append(f"solve {key}: model singular ({why}), RTL wrote")
            if write is None and event is None:
                errors.append(f"solve {key}: singular without EVT_SINGULAR")
        else:
            solves += 1
            if write is None:
                if not border:
                    errors.append(f"solve {key}: no store write (rho2 {solved['rho2']:.4f})")
            else:
                reasons = check_solve(solved, write)
                if reasons:
                    errors.append(f"solve {key} ctx {result['ctx']}: " + ", ".join(reasons))
        if write is not None:
            used_writes.add(key)
        if event is not None:
            used_events.add(key)
    for key in sorted(set(got_writes) - used_writes):
        errors.append(f"store write {key} without a job of the model")
    for key in sorted(set(got_events) - used_events):
        errors.append(f"event {key} without a singular job of the model")

    # target commits
    start = {(rec[1]): rec[2] for rec in records["T"] if rec[0] == 0}
    got_targets = [rec for rec in records["T"] if rec not in [(0, trk, start.get(trk)) for trk in range(tracks)]]
    want_targets = [
        (cycle, trk, (configs[trk].target & 0xFF) | (new[0] & 0xFF) << 8 | (new[1] & 0xFF) << 16)
        for cycle, trk, new in model.targets
    ]
    if got_targets != want_targets:
        errors.append(f"target commits: model {want_targets[:3]}.., RTL {got_targets[:3]}..")

    # nothing learnt before a track is armed, from the model's arming points
    problems, unarmed, rearmed = unarmed_problems(model, configs, stim, resets, records, tracks)
    errors += problems

    counts = {key: len(value) for key, value in records.items()}
    counts["refresh"] = refreshes
    counts["unarmed"] = unarmed
    counts["rearmed"] = rearmed
    # a track without commits would leave its step unchecked
    counts["T_per_track"] = min(sum(1 for _, track, _ in got_targets if track == trk) for trk in range(tracks))
    counts["clipped_fit"] = clipped_fit
    counts["widened"] = widened
    # register commits that met a refresh of their context, by outcome
    reads = {(cycle, trk): ctx for cycle, trk, kind, ctx, _ in model.jobs if kind == 1}
    outcomes = {(res["cycle"], res["track"]): res["kept"] for res in model.results if res["kind"] == "refresh"}
    counts["race_moved"] = counts["race_kept"] = counts["race_after"] = 0
    for cycle, trk, ctx in model.commit_points:
        for read in (cycle, cycle - 4):
            if reads.get((read, trk)) == ctx and (read + 8, trk) in outcomes:
                kind = "race_kept" if outcomes[(read + 8, trk)] else "race_moved"
                counts[kind] += 1
        if reads.get((cycle - 12, trk)) == ctx:
            counts["race_after"] += 1
    for key, least in MINIMUM[scenario].items():
        if counts.get(key, 0) < least:
            errors.append(f"only {counts.get(key, 0)} {key} records, the scenario needs {least}")
    if scenario == "off" and any(records[key] for key in "WJPE"):
        errors.append("engine off, yet it wrote")
    if scenario == "off" and got_targets:
        errors.append("engine off, yet the target moved")
    if scenario == "target_low_mu":
        # the channel's own target, independent of the model
        for trk in range(tracks):
            last = [value for cycle, track, value in got_targets if track == trk]
            taps = (signed8(last[-1] >> 8), signed8(last[-1] >> 16)) if last else None
            if taps is None or any(abs(tap - want) > DRIFT_TOL for tap, want in zip(taps, DRIFT_TAPS)):
                errors.append(f"track {trk}: last committed taps {taps}, the channel's are {DRIFT_TAPS}")
    if scenario == "pretrain" and tracks > NEVER_ARMED:
        if any(track == NEVER_ARMED for _, track in model.arms):
            errors.append(f"track {NEVER_ARMED} armed in the model, though all its training words are held")
        if any(rec[1] == NEVER_ARMED for key in "WJPE" for rec in records[key]):
            errors.append(f"track {NEVER_ARMED} never armed, yet the RTL updated or solved it")
    summary = (f"{scenario}: {counts['W']} updates, {counts['J']} solver starts, {solves} solves, "
               f"{singulars} singular ({clipped_fit} with a clipped numerator and taps that fit), "
               f"{widened} written with a numerator exponent above 0, {exact_checked} against the integer solve, "
               f"{refreshes} refreshes, {len(want_targets)} target commits, "
               f"register commits at a refresh: {counts['race_moved']} moved, {counts['race_kept']} kept, "
               f"{counts['race_after']} after, {unarmed} words while unarmed with {len(problems)} records in "
               f"their spans, {rearmed} tracks armed again after a reset")
    return summary, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    folders = sorted(path.parent for path in Path(args.dir).glob("*/dump.txt"))
    if not folders:
        print("stat_post: no dump.txt found, so nothing was compared")
        return 1
    status = 0
    for folder in folders:
        summary, errors = compare(folder)
        print(summary)
        for error in errors[:MAX_REPORTS]:
            print("  MISMATCH " + error)
        if errors:
            status = 1
    print("stat_post: " + ("FAILED" if status else "all records match the model"))
    return status


if __name__ == "__main__":
    sys.exit(main())
