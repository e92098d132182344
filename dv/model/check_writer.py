#!/usr/bin/env python3
"""Compare the writer bus, write gates and TREADY that a test dumped with the
write formatter model, for tests that do not run the read path."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from check_streams import compare_writer  # noqa: E402
from rftmodel import dumps  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="test folder with the dumps")
    args = parser.parse_args()
    problems = []
    try:
        params, writes = dumps.read_regs(os.path.join(args.dir, "regs.txt"))
        resets = dumps.read_resets(os.path.join(args.dir, "resets.txt"))
    except dumps.DumpError as error:
        print(f"CHECK FAILED: {error}")
        return 1
    total = 0
    for lane in range(params[0]):
        try:
            wr_rows = dumps.read_wr(os.path.join(args.dir, f"wr_l{lane}.txt"))
            wb_rows = dumps.read_wb(os.path.join(args.dir, f"wb_l{lane}.txt"))
            adc = dumps.read_adc(os.path.join(args.dir, f"adc_l{lane}.txt"))
        except dumps.DumpError as error:
            problems.append(str(error))
            continue
        compared, underruns, found = compare_writer(lane, wr_rows, wb_rows, writes, params,
                                                    resets, adc[-1][0] if adc else 0)
        print(f"writer lane {lane}: {compared} items compared, {underruns} underruns predicted")
        problems.extend(found)
        total += compared
    if not total:
        problems.append("no writer item was compared")
    for problem in problems:
        print(f"MISMATCH: {problem}")
    if problems:
        print(f"CHECK FAILED: {len(problems)} problems")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
