#!/usr/bin/env python3
"""Two sectors per track at random layouts and rates, with a host that keeps up."""
import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import wfmt_case as case  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--scenario", default="basic", choices=["basic", "underrun", "tlast", "tlast_missing", "stop"])
    args = parser.parse_args()
    rng = random.Random(args.seed)
    regs, starts, stops, streams = [], [], [], []
    for t in range(case.TRACKS):
        r = case.random_regs(rng)
        first = rng.randint(2, 60)
        two = case.two_sectors(rng, r, first, gap=rng.randint(8, 80))
        need = case.payload_bytes(r)
        spacing = (0, 40)
        short = None
        if args.scenario == "underrun" and t % 2 == 0:
            spacing = (100, 700)
        if args.scenario == "tlast" and t != 1:
            short = rng.randint(0, need - 1)
        one = case.steady_stream(rng, need, 0, spacing, short_last=short)
        if short is not None:
            one = one[:short + 1]
        if args.scenario == "tlast_missing" and t in (0, 2):
            # the sector's bytes without TLAST
            one = [(data, False, time) for data, _, time in one]
        if args.scenario == "tlast_missing" and t == 3:
            # TLAST one byte late
            one = [(data, False, time) for data, _, time in one]
            one.append((rng.getrandbits(8), True, one[-1][2]))
        two_bytes = case.steady_stream(rng, need, one[-1][2], spacing)
        stop = None
        if args.scenario == "stop" and t != 2:
            stop = two[1] + rng.randint(20, 4 * case.sector_span(r) - 20)
        regs.append(r)
        starts.append(two)
        stops.append(stop)
        streams.append(one + two_bytes)
    case.write_case(args.dir, rng, regs, starts, stops, streams)
    return 0


if __name__ == "__main__":
    sys.exit(main())
