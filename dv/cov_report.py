#!/usr/bin/env python3
"""Line and branch coverage of the shipped RTL per unit, and every covergroup
bin, from the coverage data that verilator_coverage merged. A point counts once
however many instances it has. Fails on an unparsed line, on a shipped file
with procedural code but no point, on no covergroup bin, and when the whole
design's line or branch coverage is below the limit, and on a missed bin that
the test plan's exclusion list does not name."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent


class ReportError(Exception):
    pass


def shipped_files(filelist):
    """The RTL files of the shipped build, as resolved paths."""
    base = filelist.parent
    files = []
    for line in filelist.read_text().splitlines():
        text = line.strip()
        if not text or text.startswith(("//", "+", "-")):
            continue
        files.append((base / text).resolve())
    if not files:
        raise ReportError(f"{filelist}: no RTL file listed")
    return files


def line_numbers(text):
    """'10,12-14' as {10, 12, 13, 14}."""
    numbers = set()
    for part in text.split(","):
        match = re.match(r"^(\d+)(?:-(\d+))?$", part)
        if not match:
            raise ReportError(f"line list '{text}' not understood")
        first = int(match.group(1))
        numbers.update(range(first, int(match.group(2) or first) + 1))
    return numbers


def read_data(path):
    """Line and branch points per source file, summed over the instances, and
    every covergroup bin with its count."""
    sections = {}
    bins = {}
    for number, line in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line")
        count = int(match.group(2))
        fields = {}
        for part in match.group(1).split("\x01"):
            if part:
                name, _, value = part.partition("\x02")
                fields[name] = value
        kind = fields.get("t", "")
        if fields.get("page", "").startswith("v_covergroup/"):
            name = fields.get("h", "")
            if not name:
                raise ReportError(f"{path}:{number}: covergroup bin without a name")
            bins[name] = bins.get(name, 0) + count
        elif kind in ("line", "branch"):
            if not all(key in fields for key in ("f", "l", "n", "o")):
                raise ReportError(f"{path}:{number}: {kind} point without a place")
            lines, branches = sections.setdefault(Path(fields["f"]).resolve(), ({}, {}))
            for line_number in line_numbers(fields.get("S", fields["l"])):
                lines[line_number] = lines.get(line_number, 0) + count
            if kind == "branch":
                place = (int(fields["l"]), int(fields["n"]), fields["o"])
                branches[place] = branches.get(place, 0) + count
    return sections, bins


def read_exclusions(path):
    """Bin name and reason of each line of the test plan's exclusion list."""
    excluded = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition(" ")
        if not reason.strip():
            raise ReportError(f"{path}:{number}: bin {name} is excluded without a reason")
        excluded[name] = reason.strip()
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dat", required=True, help="merged coverage data")
    parser.add_argument("--exclude", nargs="*", default=[], help="shipped files left out, for the reason in the verification chapter")
    parser.add_argument("--filelist", default=str(ROOT / "rtl" / "rft_rdc.f"))
    parser.add_argument("--limit", type=float, default=90.0, help="least line and branch coverage, percent")
    parser.add_argument("--out", help="also write the report here")
    parser.add_argument("--bin-exclusions", help="cover bins left out, one a line with its reason")
    args = parser.parse_args()

    report = []
    try:
        files = shipped_files(Path(args.filelist))
        if not Path(args.dat).is_file():
            raise ReportError(f"{args.dat} is missing")
        sections, bins = read_data(Path(args.dat))
        bin_exclusions = read_exclusions(Path(args.bin_exclusions)) if args.bin_exclusions else {}
        excluded = [(ROOT / name).resolve() for name in args.exclude]
        for path in excluded:
            if not path.is_file() or (ROOT / "rtl" / "sim").resolve() in path.parents:
                raise ReportError(f"{path} is excluded but is no shipped RTL file")
    except (ReportError, OSError) as error:
        print(f"coverage FAIL: {error}")
        return 1

    failures = []
    rows = []
    totals = [0, 0, 0, 0]
    # include files of the shipped RTL are measured too
    rtl = (ROOT / "rtl").resolve()
    models = rtl / "sim"
    for path in sorted(sections):
        if rtl in path.parents and models not in path.parents and path not in files:
            files.append(path)

    notes = []
    for path in files:
        name = path.relative_to(ROOT)
        if path in excluded:
            notes.append(f"excluded: {name}")
            continue
        if path not in sections:
            # a file of instances and assignments has no line or branch point
            if re.search(r"\b(always|initial)\b", path.read_text()):
                failures.append(f"{name} has procedural code but no coverage point")
            else:
                notes.append(f"no coverage point (no procedural code): {name}")
            continue
        lines, branches = sections[path]
        counts = (sum(1 for count in lines.values() if count), len(lines),
                  sum(1 for count in branches.values() if count), len(branches))
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append((path.name.removeprefix("rft_").removesuffix(".v"), *counts))

    report.append(f"{'unit':18} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
    for unit, line_hit, line_total, branch_hit, branch_total in rows:
        report.append(f"{unit:18} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f} "
                      f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    report.append(f"{'design':18} {totals[0]:6}/{totals[1]:<6} {line_pct:6.1f} "
                  f"{totals[2]:6}/{totals[3]:<6} {branch_pct:6.1f}")
    if line_pct < args.limit:
        failures.append(f"line coverage {line_pct:.1f}% is below {args.limit:.0f}%")
    if branch_pct < args.limit:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {args.limit:.0f}%")

    report.extend(notes)
    report.append("")
    if not bins:
        failures.append(f"{args.dat} holds no covergroup bin")
    missed = sorted(name for name, count in bins.items() if count == 0)
    report.append(f"cover points: {len(bins) - len(missed)} of {len(bins)} bins hit, "
                  f"{len(bin_exclusions)} excluded")
    for name in sorted(bins):
        mark = "hit " if bins[name] else ("excl" if name in bin_exclusions else "MISS")
        report.append(f"  {mark} {bins[name]:9} {name}")
    for name in sorted(set(bin_exclusions) - set(bins)):
        failures.append(f"excluded bin {name} is no bin of the coverage data")
    for name in missed:
        if name not in bin_exclusions:
            failures.append(f"bin {name} was not hit and is not excluded")

    for failure in failures:
        report.append(f"coverage FAIL: {failure}")
    if not failures:
        report.append(f"coverage ok: lines {line_pct:.1f}%, branches {branch_pct:.1f}% of the shipped RTL")
    text = "\n".join(report)
    print(text)
    if args.out:
        Path(args.out).write_text(text + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
