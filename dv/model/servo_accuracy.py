#!/usr/bin/env python3
"""Position accuracy of the servo demodulator: rms error of the design's
PES and of the floating-point demodulator against the pattern's true
lateral position, over the position samples that both give as valid, of
every head. In a folder with servo_words.txt, also the LPOS target: every
word of the pattern that a head passed in LOCK, at least 100 of them, read
equal to the written word."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_servo  # noqa: E402
from rftmodel import servo  # noqa: E402
from rftmodel.dumps import DumpError  # noqa: E402

RATIO_LIMIT = 1.3
# a design that loses position samples the float demodulator keeps fails
COVERAGE_LIMIT = 0.95
# every LPOS word correct over 100 words per direction
LPOS_WORDS_MIN = 100
WORD_FRAMES = servo.LPOS_BITS


def read_truth(path):
    """servo_truth_h<h>.txt: arrays of the columns by name."""
    check_servo.nonempty(path)
    columns = None
    rows = []
    name = os.path.basename(path)
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if parts[0] == "#":
                if len(parts) > 1 and parts[1] == "columns":
                    columns = parts[2:]
                continue
            if columns is None or len(parts) != len(columns):
                raise DumpError(f"{name}:{number}: expected the {len(columns or [])} columns "
                                f"of the header")
            rows.append(parts)
    if columns is None or not rows:
        raise DumpError(f"{name}: no column header or no frame")
    truth = {}
    for index, column in enumerate(columns):
        values = [row[index] for row in rows]
        if column in ("dir",):
            truth[column] = values
        elif column == "drop":
            truth[column] = np.array([int(value, 16) for value in values])
        else:
            truth[column] = np.array([float(value) for value in values])
    order = np.argsort(truth["cycle_last"])
    return {key: (np.asarray(value)[order] if not isinstance(value, list)
                  else [value[i] for i in order]) for key, value in truth.items()}


def frame_of(cycles, truth):
    """Truth frame of each record from the cycle in which it was made or
    taken: the last frame whose last stripe the reader passed before, within
    half a frame."""
    last = truth["cycle_last"]
    span = np.median(last[1:] - last[:-1]) if len(last) > 1 else np.inf
    index = np.searchsorted(last, cycles, side="right") - 1
    valid = (index >= 0) & (np.asarray(cycles) - last[np.maximum(index, 0)] < 0.5 * span)
    return np.where(valid, index, -1)


def errors(cycles, positions, truth):
    """Position errors (um) of records made in cycles, positions as
    (pos1, pos2) with None where not valid, by (truth frame, sample)."""
    found = frame_of(np.asarray(cycles, dtype=float), truth)
    values = {}
    for frame, (first, second) in zip(found, positions):
        if frame < 0 or truth["drop"][frame]:
            continue
        if first is not None:
            values[(int(truth["frame"][frame]), 1)] = first - truth["y_ab_um"][frame]
        if second is not None:
            values[(int(truth["frame"][frame]), 2)] = second - truth["y_cd_um"][frame]
    return values


def measure(folder):
    data = check_servo.load(folder)
    records = check_servo.read_records(os.path.join(folder, "servo_out.txt"))
    heads = [head for head in range(servo.HEADS)
             if os.path.exists(os.path.join(folder, f"servo_truth_h{head}.txt"))]
    if not heads:
        raise DumpError("no servo_truth_h<h>.txt")
    results, _ = servo.run_model(data["samples"], data["writes"], data["marks"], data["resets"],
                                 exact=False, heads=set(heads))
    design = {}
    floating = {}
    for head in heads:
        truth = read_truth(os.path.join(folder, f"servo_truth_h{head}.txt"))
        seen = [(cycle, servo.decode_record(value)) for cycle, value, _ in records
                if value & 3 == head]
        for key, value in errors([cycle for cycle, _ in seen],
                                 [(servo.pes_um(fields["pes1"]) if fields["pes1_valid"] else None,
                                   servo.pes_um(fields["pes2"]) if fields["pes2_valid"] else None)
                                  for _, fields in seen], truth).items():
            design[(head,) + key] = value
        made = results[head].records
        for key, value in errors([record.cycle for record in made],
                                 [(record.pos1_um, record.pos2_um) for record in made],
                                 truth).items():
            floating[(head,) + key] = value
    return heads, design, floating


def read_rows(path, columns):
    """Lines of whitespace-separated fields, without comments."""
    check_servo.nonempty(path)
    rows = []
    name = os.path.basename(path)
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts or parts[0].startswith("#"):
                continue
            if len(parts) != columns:
                raise DumpError(f"{name}:{number}: expected {columns} fields")
            rows.append(parts)
    return rows


def lpos_target(folder):
    """(words of the pattern passed in LOCK, words read equal to them, words
    left out for a removed stripe, words read that are no word of the
    pattern, words read with the erased flag). A word counts when the head
    made a record of each of its 36 frames in one stretch of LOCK."""
    seen = {}
    for head, _, value in read_rows(os.path.join(folder, "servo_words.txt"), 3):
        seen.setdefault(int(head), []).append(int(value, 16))
    records = check_servo.read_records(os.path.join(folder, "servo_out.txt"))
    passed = correct = left_out = wrong = flagged = 0
    for head in range(servo.HEADS):
        path = os.path.join(folder, f"servo_lpos_h{head}.txt")
        if not os.path.exists(path):
            continue
        truth = read_truth(os.path.join(folder, f"servo_truth_h{head}.txt"))
        mine = [(cycle, value) for cycle, value, _ in records if value & 3 == head]
        found = frame_of(np.array([cycle for cycle, _ in mine], dtype=float), truth)
        stretch = 0
        stretch_of = {}
        for index, (_, value) in zip(found, mine):
            if index >= 0:
                stretch_of[int(truth["frame"][index])] = stretch
            if not servo.decode_record(value)["lock"]:
                stretch += 1
        dropped = {int(frame) for frame, mask in zip(truth["frame"], truth["drop"]) if mask}
        words = {}
        spoiled = []
        for _, first, data, _ in read_rows(path, 4):
            frames = range(int(first), int(first) + WORD_FRAMES)
            if len({stretch_of.get(frame) for frame in frames}) != 1 or frames[0] not in stretch_of:
                continue
            if dropped.intersection(frames):
                # a word read with a removed stripe need only match elsewhere
                mask = sum(1 << (WORD_FRAMES - 1 - offset) for offset, frame in enumerate(frames)
                           if frame in dropped) & ((1 << servo.WORD_W) - 1)
                spoiled.append((int(data, 16), mask))
                left_out += 1
                continue
            words[int(data, 16)] = False
        values = seen.get(head, [])
        flagged += sum((value >> servo.WORD_W) & 1 for value in values)
        for value in values:
            data = value & ((1 << servo.WORD_W) - 1)
            if data in words and not words[data]:
                words[data] = True
            elif not any((data ^ written) & ~mask == 0 for written, mask in spoiled):
                wrong += 1
        passed += len(words)
        correct += sum(words.values())
    if not passed and not seen:
        raise DumpError("no LPOS word of the pattern passed in LOCK")
    return passed, correct, left_out, wrong, flagged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", nargs="+", required=True, help="test folders")
    args = parser.parse_args()
    failures = 0
    ratios = []
    for folder in args.dir:
        name = os.path.basename(os.path.normpath(folder))
        try:
            heads, design, floating = measure(folder)
        except DumpError as error:
            print(f"{name}: FAIL: {error}")
            failures += 1
            continue
        common = sorted(set(design) & set(floating))
        if not common:
            print(f"{name}: FAIL: {len(design)} design and {len(floating)} float position "
                  f"samples, none of the same frame")
            failures += 1
            continue
        both_design = np.array([design[key] for key in common])
        both_float = np.array([floating[key] for key in common])
        rms_design = float(np.sqrt(np.mean(both_design ** 2)))
        rms_float = float(np.sqrt(np.mean(both_float ** 2)))
        ratio = rms_design / rms_float if rms_float > 0 else float("inf")
        ratios.append(ratio)
        problems = []
        if ratio > RATIO_LIMIT:
            problems.append(f"ratio above {RATIO_LIMIT}")
        if len(design) < COVERAGE_LIMIT * len(floating):
            problems.append(f"design has fewer than {COVERAGE_LIMIT:.0%} of the float samples")
        verdict = "PASS" if not problems else "FAIL (" + ", ".join(problems) + ")"
        print(f"{name}: heads {','.join(map(str, heads))}: {len(common)} samples of both "
              f"({len(design)} design, {len(floating)} float); design rms "
              f"{rms_design * 1000:.1f} nm, mean {np.mean(both_design) * 1000:+.1f} nm; "
              f"float rms {rms_float * 1000:.1f} nm; ratio {ratio:.3f} "
              f"(target at most {RATIO_LIMIT}): {verdict}")
        failures += bool(problems)
        words_file = os.path.join(folder, "servo_words.txt")
        if os.path.exists(words_file) or "lpos" in name:
            try:
                passed, correct, left_out, wrong, flagged = lpos_target(folder)
            except DumpError as error:
                print(f"{name}: LPOS FAIL: {error}")
                failures += 1
                continue
            ok = passed >= LPOS_WORDS_MIN and correct == passed and not wrong
            print(f"{name}: LPOS {correct} of {passed} words of the pattern passed in LOCK read "
                  f"equal to the written word (target every word, at least {LPOS_WORDS_MIN}), "
                  f"{wrong} read wrong or twice, {flagged} flagged erased, {left_out} left out "
                  f"for a removed stripe: {'PASS' if ok else 'FAIL'}")
            failures += not ok
    worst = f"{max(ratios):.3f}" if ratios else "none"
    print(f"servo accuracy: {len(args.dir) - failures} of {len(args.dir)} folders pass, "
          f"worst ratio {worst}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
