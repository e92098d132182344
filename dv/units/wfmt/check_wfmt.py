#!/usr/bin/env python3
"""Compares the write formatter dump of a case folder with the model."""
import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from wfmt_model import run_track  # noqa: E402

NAMES = ["wr_period", "wr_cfg", "sync_pattern", "sync_cfg", "resync_pattern", "resync_cfg", "sector_cfg"]
MAX_REPORTS = 20


def read_case(folder):
    lines = (folder / "config.txt").read_text().split("\n")
    end = int(lines[0])
    tracks = []
    for line in lines[1:]:
        words = line.split()
        if not words:
            continue
        regs = {name: int(word, 16) for name, word in zip(NAMES, words[1:8])}
        first, arm, stop = int(words[8]), int(words[9]), int(words[10])
        starts = [first] + ([arm] if arm >= 0 else [])
        tracks.append((regs, starts, None if stop < 0 else stop))
    return end, tracks


def read_dump(folder, count):
    seen = {key: [[] for _ in range(count)] for key in ("cell", "gate", "ready", "take", "event")}
    for line in (folder / "wfmt_dump.txt").read_text().splitlines():
        words = line.split()
        if words[0] == "cell":
            cycle, track, nrz, code = map(int, words[1:5])
            seen["cell"][track].append((cycle, nrz, code))
        elif words[0] == "gate":
            cycle, track, value = map(int, words[1:4])
            seen["gate"][track].append((cycle, value))
        elif words[0] == "ready":
            cycle, track = map(int, words[1:3])
            seen["ready"][track].append(cycle)
        elif words[0] == "take":
            cycle, track = map(int, words[1:3])
            seen["take"][track].append((cycle, (int(words[3], 16), int(words[4]))))
        elif words[0] == "event":
            cycle, track, code = int(words[1]), int(words[2]), int(words[3], 16)
            if code != 1 << 14:
                seen["event"][track].append((cycle, -1))
            seen["event"][track].append(cycle)
    return seen


def compare(name, track, got, want, errors):
    if got == want:
        return
    for index in range(max(len(got), len(want))):
        g = got[index] if index < len(got) else None
        w = want[index] if index < len(want) else None
        if g != w:
            errors.append(f"track {track} {name}[{index}]: got {g}, expected {w} "
                          f"({len(got)} seen, {len(want)} expected)")
            return


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    folder = Path(parser.parse_args().dir)
    end, tracks = read_case(folder)
    seen = read_dump(folder, len(tracks))
    errors = []
    cells_checked = 0
    for track, (regs, starts, stop) in enumerate(tracks):
        # the head cycle of a take is the cycle of the handshake
        takes = dict(seen["take"][track])
        cells, gates, ready, underruns, problems = run_track(track, regs, starts, stop, takes, end)
        errors.extend(f"track {track}: {text}" for text in problems)
        compare("cell", track, seen["cell"][track], cells, errors)
        compare("gate", track, seen["gate"][track], gates, errors)
        compare("ready", track, seen["ready"][track], sorted(ready), errors)
        compare("underrun", track, seen["event"][track], underruns, errors)
        cells_checked += len(cells)
    for line in errors[:MAX_REPORTS]:
        print("MISMATCH", line)
    print(f"write formatter: {len(tracks)} tracks, {cells_checked} cells compared, {len(errors)} mismatches")
    if cells_checked == 0:
        print("no cell was expected, the case checks nothing")
        return 1
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
