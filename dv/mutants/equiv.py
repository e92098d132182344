#!/usr/bin/env python3
"""Proves rows of mutants.tsv equivalent to the unchanged RTL with eqy."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
from draw import read_table  # noqa: E402
from run import apply_row  # noqa: E402


def prove(row, root, out, jobs, timeout):
    """Runs the row's proof file in out/ID and returns (passed, reason)."""
    proof = HERE / "eqy" / f"{row['id']}.eqy"
    if not proof.is_file():
        return False, f"no proof file {proof.relative_to(root)}"
    work = out / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    # gold is the tree as it stands, gate the same tree with the row applied
    shutil.copytree(root / "rtl", work / "gold" / "rtl")
    shutil.copytree(root / "rtl", work / "gate" / "rtl")
    if not apply_row(work / "gate", row):
        return False, f"{row['file']}:{row['line']} no longer reads '{row['old']}'"

    shutil.copy2(proof, work / "proof.eqy")
    command = ["eqy", "-f", "-j", str(jobs), "-d", "eqy", "proof.eqy"]
    try:
        with open(work / "eqy.log", "w") as log:
            result = subprocess.run(command, cwd=work, stdin=subprocess.DEVNULL, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=timeout)
    except FileNotFoundError:
        return False, "eqy is not installed"
    except subprocess.TimeoutExpired:
        return False, f"no answer within {timeout} s"
    text = (work / "eqy.log").read_text()
    if result.returncode == 0 and "Successfully proved designs equivalent" in text:
        return True, ""
    return False, f"eqy exit {result.returncode}, see {work / 'eqy.log'}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+", help="rows to prove")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "equiv")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    root = args.root.resolve()

    _, rows = read_table(args.table)
    known = {row["id"]: row for row in rows}
    missing = [name for name in args.ids if name not in known]
    if missing:
        print("error: no row " + ", ".join(missing))
        return 1

    failed = 0
    for name in args.ids:
        passed, reason = prove(known[name], root, args.out.resolve(), args.jobs, args.timeout)
        print(f"{'equivalent' if passed else 'not proved':11} {name}" + (f": {reason}" if reason else ""))
        failed += not passed
    print(f"{len(args.ids) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
