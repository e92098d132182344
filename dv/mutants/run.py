#!/usr/bin/env python3
"""Applies rows of mutants.tsv to copies of the tree and runs each row's test."""

import argparse
import json
import os
import shutil
import subprocess
import sys
import time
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


def prove(row, args):
    """Runs the row's proofs through equiv.py, whose exit status is the verdict."""
    command = [sys.executable, str(HERE / "equiv.py"), row["id"], "--out", str(args.out / "equiv"),
               "--jobs", "1", "--timeout", str(args.equiv_timeout)]
    log = args.out / "equiv" / f"{row['id']}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log, "w") as handle:
        result = subprocess.run(command, stdin=subprocess.DEVNULL, stdout=handle, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    if result.returncode == 0:
        return "proved", f"{seconds:.0f} s"
    lines = [line for line in log.read_text().splitlines() if line.strip()]
    return "not-proved", f"{seconds:.0f} s, " + (lines[-1] if lines else f"equiv.py exit {result.returncode}")


def fail(message):
    print(f"error: {message}")
    print("0 passed, 1 failed")
    return 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to run (default: the whole table)")
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=900, help="seconds for each test")
    parser.add_argument("--equiv-timeout", type=int, default=1200, help="seconds for each proof file")
    parser.add_argument("--update", action="store_true", help="write test results into the status column")
    args = parser.parse_args()
    args.root = args.root.resolve()
    args.out = args.out.resolve()
    args.table = args.table.resolve()

    if not os.environ.get("RFT_SIM_RUN"):
        return fail("the simulator commands are not set: run make mutants")

    header, rows = read_table(args.table)
    if not rows:
        print("mutants: the table has no row yet")
        print("0 passed, 0 failed")
        return 0
    waived = [row for row in rows if row["status"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        return fail(f"{len(waived)} rows are waived, more than {MAX_WAIVED}")
    if args.ids:
        known = {row["id"] for row in rows}
        missing = [name for name in args.ids if name not in known]
        if missing:
            return fail("no row " + ", ".join(missing))
        selected = [row for row in rows if row["id"] in args.ids]
    else:
        selected = rows

    proofs = [row for row in selected if row["status"].startswith("equivalent:")]
    skipped = [row for row in selected if row in waived]
    kills = [row for row in selected if row not in proofs and row not in skipped]
    untested = [row for row in kills if row["test"] in ("", "-")]
    kills = [row for row in kills if row not in untested]

    start = time.monotonic()
    args.out.mkdir(parents=True, exist_ok=True)
    baseline_tree = args.out / "baseline" / "tree"
    copy_tree(args.root, baseline_tree)
    tests = sorted({row["test"] for row in kills})
    # Proofs take longest, so they start first and share the jobs with the
    # baselines and the test runs.
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        proof_futures = [(row, pool.submit(prove, row, args)) for row in proofs]
        base_futures = {test: pool.submit(run_test, baseline_tree, args.out / "baseline" / "tests", test,
                                          args.timeout) for test in tests}
        baselines = {test: future.result() for test, future in base_futures.items()}
        kill_futures = [(row, pool.submit(judge, row, args, args.root, baselines)) for row in kills]
        outcomes = [(row, future.result()) for row, future in kill_futures]
        outcomes += [(row, future.result()) for row, future in proof_futures]
    outcomes += [(row, ("undecided", "no test and no proof")) for row in untested]
    outcomes += [(row, ("waived", row["status"].split(":", 1)[1].strip())) for row in skipped]

    order = {row["id"]: index for index, row in enumerate(rows)}
    for row, (status, reason) in sorted(outcomes, key=lambda item: order[item[0]["id"]]):
        how = f"by {row['test']}" if row in kills else ""
        line = f"{status:13} {row['id']} {row['file']}:{row['line']} {how}".rstrip()
        if status == "waived":
            line += ": " + reason[:100] + ("..." if len(reason) > 100 else "")
        elif reason and status != "killed":
            line += ": " + reason
        print(line)
        if args.update and row in kills:
            row["status"] = status

    if args.update:
        with open(args.table, "w") as table:
            table.write("\n".join(header) + "\n")
            for row in rows:
                table.write("\t".join(row[column] for column in COLUMNS) + "\n")

    names = ("killed", "proved", "waived", "survived", "no-build")
    counts = {name: sum(1 for _, (status, _) in outcomes if status == name) for name in names}
    other = len(outcomes) - sum(counts.values())
    print(f"mutants: {len(selected)} of {len(rows)} rows in {time.monotonic() - start:.0f} s: "
          f"{counts['killed']} killed, {counts['proved']} proved equivalent, {counts['waived']} waived, "
          f"{counts['survived']} survived, {counts['no-build']} not built, "
          f"{other} undecided, timed out or not run")
    # A row that the table already lists as survived is a known issue, so it
    # does not fail the run, as a test tagged @known does not.
    known = [row["id"] for row, (status, _) in outcomes
             if status == "survived" and row["status"] == "survived"]
    if known:
        print("known survivors: " + ", ".join(known))
    passed = counts["killed"] + counts["proved"] + counts["waived"]
    open_rows = len(outcomes) - passed - len(known)
    print(f"{passed} passed, {open_rows} failed")
    return 1 if open_rows else 0


if __name__ == "__main__":
    sys.exit(main())
