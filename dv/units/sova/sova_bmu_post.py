#!/usr/bin/env python3
"""Compares the branch-metric and ACS words that tb_sova_bmu dumped with the
model's expected words, in order and bit for bit."""

import argparse
import sys
from pathlib import Path

STREAMS = (("bmu_l0.txt", "exp_bmu.txt"), ("acs_l0.txt", "exp_acs.txt"))


def normalize(line, stream):
    words = line.split()
    if stream == "acs_l0.txt":
        # decisions and deltas are hexadecimal, the rest decimal
        return [int(words[0]), int(words[1]), int(words[2], 16), int(words[3], 16)] + [
            int(word) for word in words[4:]]
    return [int(word) for word in words]


def compare(folder):
    failures = 0
    for seen_name, expected_name in STREAMS:
        seen = [normalize(line, seen_name)
                for line in (folder / seen_name).read_text().splitlines() if line.strip()]
        expected_lines = (folder / expected_name).read_text().splitlines()[1:]
        expected = [normalize(line, seen_name) for line in expected_lines if line.strip()]
        mismatches = [(index, want, got) for index, (want, got) in enumerate(zip(expected, seen))
                      if want != got]
        if len(seen) != len(expected):
            print(f"{folder.name}/{seen_name}: {len(seen)} words, expected {len(expected)}")
            failures += 1
        for index, want, got in mismatches[:5]:
            print(f"{folder.name}/{seen_name} word {index}: expected {want}, seen {got}")
        failures += len(mismatches)
        print(f"{folder.name}/{seen_name}: compared {min(len(seen), len(expected))} words, "
              f"{len(mismatches)} differ")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    folders = sorted(path.parent for path in Path(args.dir).glob("*/bmu_l0.txt"))
    if not folders:
        print("no dumped scenario found")
        return 1
    failures = sum(compare(folder) for folder in folders)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
