#!/usr/bin/env python3
"""Applies rows of mutants.tsv to copies of the tree and runs each row's test."""

import argparse
import json
import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(HERE))
from draw import COLUMNS, find_line, read_table  # noqa: E402

MAX_WAIVED = 2
# doc is copied because the interpolator gain check reads its figures from
# the timing recovery chapter
COPIED = ("rtl", "dv", "doc", "syn", "tools", "Makefile")


def copy_tree(root, destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for name in COPIED:
        source = root / name
        if source.is_dir():
            shutil.copytree(source, destination / name, ignore=ignore)
        elif source.is_file():
            shutil.copy2(source, destination / name)


def apply_row(tree, row):
    """Replaces the row's line, found by its number or else as the one line of
    the file with the old text; False when the line is gone."""
    path = tree / row["file"]
    number = find_line(path, row)
    if number is None:
        return False
    lines = path.read_text().split("\n")
    index = number - 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True


def run_test(tree, out, test, timeout):
    """Runs one test of the tree through the test runner and returns its result."""
    command = [
        sys.executable, str(tree / "dv" / "run_tests.py"), "--root", str(tree), "--out", str(out),
        "--jobs", "1", "--timeout", str(timeout), test,
    ]
    shutil.rmtree(out / test, ignore_errors=True)
    out.mkdir(parents=True, exist_ok=True)
    with open(out.parent / f"{out.name}.log", "w") as log:
        subprocess.run(command, stdin=subprocess.DEVNULL, stdout=log, stderr=subprocess.STDOUT, env=os.environ)
    result_file = out / test / "result.json"
    if not result_file.is_file():
        return {"status": "error", "reason": "the runner wrote no result"}
    return json.loads(result_file.read_text())


def judge(row, args, root, baselines):
    work = args.out / row["id"]
    base = baselines.get(row["test"])
    if base is None or base["status"] != "pass":
        return "baseline-fail", f"test {row['test']} fails without the fault"
    tree = work / "tree"
    copy_tree(root, tree)
    if not apply_row(tree, row):
        return "line-gone", f"{row['file']}:{row['line']} no longer reads '{row['old']}'"
    result = run_test(tree, work / "tests", row["test"], args.timeout)
    status = result["status"]
    if status == "pass":
        return "survived", ""
    if status == "build":
        return "no-build", result["reason"]
    if status == "timeout":
        return "timeout", result["reason"]
    if status in ("fail", "post"):
        return "killed", result["reason"]
    return "error", result["reason"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to run (default: see --in-ci)")
    parser.add_argument("--in-ci", action="store_true", help="the rows with in_ci 1")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--update", action="store_true", help="write the results into the status column")
    args = parser.parse_args()
    root = args.root.resolve()
    args.out = args.out.resolve()

    if not os.environ.get("RFT_SIM_RUN"):
        print("error: the simulator commands are not set: run make mutants")
        print("0 passed, 1 failed")
        return 1

    header, rows = read_table(args.table)
    waived = [row for row in rows if row["status"].startswith(("waived:", "equivalent:"))]
    if sum(1 for row in rows if row["status"].startswith("waived:")) > MAX_WAIVED:
        print(f"error: more than {MAX_WAIVED} rows are waived")
        print("0 passed, 1 failed")
        return 1
    if args.ids:
        known = {row["id"] for row in rows}
        missing = [name for name in args.ids if name not in known]
        if missing:
            print("error: no row " + ", ".join(missing))
            print("0 passed, 1 failed")
            return 1
        selected = [row for row in rows if row["id"] in args.ids]
    elif args.in_ci:
        selected = [row for row in rows if row["in_ci"] == "1"]
    else:
        selected = rows
    selected = [row for row in selected if row not in waived]

    if not rows:
        print("mutants: the table has no row yet")
        print("0 passed, 0 failed")
        return 0
    if not selected:
        print("error: the table has rows but none is selected to run")
        print("0 passed, 1 failed")
        return 1
    untested = [row["id"] for row in selected if row["test"] in ("", "-")]
    if untested:
        print("error: rows without a test: " + ", ".join(untested))
        print("0 passed, 1 failed")
        return 1

    args.out.mkdir(parents=True, exist_ok=True)
    baselines = {}
    baseline_tree = args.out / "baseline" / "tree"
    copy_tree(root, baseline_tree)
    tests = sorted({row["test"] for row in selected})
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {test: pool.submit(run_test, baseline_tree, args.out / "baseline" / "tests", test, args.timeout) for test in tests}
        baselines = {test: future.result() for test, future in futures.items()}
        outcomes = list(pool.map(lambda row: (row, judge(row, args, root, baselines)), selected))

    killed = 0
    for row, (status, reason) in outcomes:
        line = f"{status:13} {row['id']} {row['file']}:{row['line']} by {row['test']}"
        print(line + (f": {reason}" if reason and status != "killed" else ""))
        killed += status == "killed"
        if args.update:
            row["status"] = status
    for row in waived:
        print(f"{'not run':13} {row['id']} {row['status']}")

    if args.update:
        with open(args.table, "w") as table:
            table.write("\n".join(header) + "\n")
            for row in rows:
                table.write("\t".join(row[column] for column in COLUMNS) + "\n")

    failed = len(outcomes) - killed
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
