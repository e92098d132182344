#!/usr/bin/env python3
"""Summary of a gatesyn run of tools/synth.tcl: cells, budget per unit, macros, timing."""

import argparse
import fnmatch
import math
import re
import sys
from pathlib import Path

MACRO_PATTERNS = ("fakeram*", "fakeregfile*")
CELLS_PER_TRACK_TARGET = 30000


class ReportError(Exception):
    pass


def base_name(module):
    """Module name without the variant suffixes that kept hierarchy adds."""
    return re.sub(r"(__[0-9a-f]+)?(\$\w+)?$", "", module)


def is_macro(cell):
    return any(fnmatch.fnmatch(cell, pattern) for pattern in MACRO_PATTERNS)


def parse_cells(path):
    """Sections of report_cell_usage: own cells and submodules per module."""
    modules = {}
    hierarchy = None
    current = None
    in_submodules = False
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            current = {"cells": {}, "submodules": {}}
            if name == "design hierarchy":
                hierarchy = current
            else:
                modules[name] = current
            in_submodules = False
            continue
        if current is None:
            continue
        fields = line.split()
        if len(fields) >= 3 and fields[1] == "-" and fields[2] == "submodules":
            in_submodules = True
            continue
        if in_submodules and len(fields) == 3 and fields[1] == "-":
            current["submodules"][fields[2]] = int(fields[0])
            continue
        if len(fields) == 3 and re.match(r"^\d+$", fields[0]) and re.match(r"^[\d.]+$", fields[1]):
            if fields[2] != "cells":
                current["cells"][fields[2]] = current["cells"].get(fields[2], 0) + int(fields[0])
    if not modules or hierarchy is None:
        raise ReportError(f"{path}: no module sections or no design hierarchy section")
    return modules, hierarchy


def parse_results(path):
    values = {}
    for line in path.read_text().splitlines():
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack)\s+(\S+)$", line)
        if match:
            values[match.group(1)] = match.group(2)
    for key in ("cells", "area", "worst slack", "total negative slack"):
        if key not in values:
            raise ReportError(f"{path}: no '{key}' line")
    return values


def parse_paths(path):
    paths = []
    lines = path.read_text().splitlines()
    for index, line in enumerate(lines):
        match = re.match(r"^Endpoint (\S+), slack (\S+)$", line)
        if match:
            start = re.match(r"^Startpoint ([^,\s]+)", lines[index + 1]) if index + 1 < len(lines) else None
            if not start:
                raise ReportError(f"{path}:{index + 2}: no Startpoint after an Endpoint")
            paths.append((float(match.group(2)), start.group(1), match.group(1)))
    if not paths:
        raise ReportError(f"{path}: no timed path")
    return paths


def block_worst_path(paths, instance):
    """Worst listed path that starts or ends in a block instance: (slack,
    start, end), or None with the slack of the last listed path."""
    for slack, start, end in sorted(paths):
        if start.startswith(instance + "/") or end.startswith(instance + "/"):
            return (slack, start, end), None
    return None, max(slack for slack, _, _ in paths)


def worst_paths(paths, count):
    """The worst paths with the lane index masked, so that one path of
    every lane takes one row: (slack, lanes, start, end)."""
    merged = {}
    for slack, start, end in sorted(paths):
        key = tuple(re.sub(r"g_lane\[\d+\]", "g_lane[*]", name) for name in (start, end))
        if key in merged:
            merged[key][1] += 1
        else:
            merged[key] = [slack, 1]
    rows = sorted((slack, lanes, start, end) for (start, end), (slack, lanes) in merged.items())
    return rows[:count]


def top_instances(path, top):
    """Instances in the top module of the netlist: {instance: module}."""
    instances = {}
    inside = False
    for line in path.read_text().splitlines():
        if re.match(r"^module " + re.escape(top) + r"\b", line):
            inside = True
        elif inside and line.startswith("endmodule"):
            break
        elif inside:
            match = re.match(r"^\s*(rft_\S+) \\?(\S+)\s*\(", line)
            if match:
                instances[match.group(2)] = match.group(1)
    return instances


def parse_estimate(path):
    """Slack of the note that times the netlist by an estimate of the layout."""
    match = re.search(r"the clock of (\d+) ps is (?:met with (\S+) ps to spare|missed by (\S+) ps)", path.read_text())
    if not match:
        raise ReportError(f"{path}: no FLOW-040 note with the slack of the clock")
    return float(match.group(2)) if match.group(2) else -float(match.group(3))


def read_budget(path):
    lines = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "unit":
            continue
        if len(fields) != 3 or not fields[2].isdigit():
            raise ReportError(f"{path}:{number}: expected unit, modules and cells separated by tabs")
        lines.append((fields[0], fields[1].split(), int(fields[2])))
    if not lines:
        raise ReportError(f"{path}: no budget line")
    return lines


def own_std_cells(module):
    return sum(count for cell, count in module["cells"].items() if not is_macro(cell))


def hierarchical_std_cells(modules, name):
    module = modules.get(name)
    if module is None:
        raise ReportError(f"module {name} is instantiated but has no section")
    total = own_std_cells(module)
    for child, count in module["submodules"].items():
        total += count * hierarchical_std_cells(modules, child)
    return total


def hierarchical_macros(modules, name):
    module = modules[name]
    total = sum(count for cell, count in module["cells"].items() if is_macro(cell))
    for child, count in module["submodules"].items():
        total += count * hierarchical_macros(modules, child)
    return total


def module_tree(modules, instances, depth=0):
    """(depth, module, instances, cells, macros) below a list of instances,
    with the instances of one module at a level added up."""
    groups = {}
    for name in instances:
        groups.setdefault(base_name(name), []).append(name)
    for module in sorted(groups):
        members = groups[module]
        cells = sum(hierarchical_std_cells(modules, name) for name in members)
        macros = sum(hierarchical_macros(modules, name) for name in members)
        yield depth, module, len(members), cells, macros
        children = []
        for name in members:
            for child, count in modules[name]["submodules"].items():
                children += [child] * count
        yield from module_tree(modules, children, depth + 1)


def budget_line_of(budget, module):
    for index, (_, patterns, _) in enumerate(budget):
        if any(fnmatch.fnmatch(base_name(module), pattern) for pattern in patterns):
            return index
    return None


def attribute(modules, budget, name, line, totals):
    """Adds the cells below name to the budget lines, nearest match first."""
    own_line = budget_line_of(budget, name)
    if own_line is not None:
        line = own_line
    totals[line] = totals.get(line, 0) + own_std_cells(modules[name])
    for child, count in modules[name]["submodules"].items():
        if child not in modules:
            raise ReportError(f"module {child} is instantiated but has no section")
        for _ in range(count):
            attribute(modules, budget, child, line, totals)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path, help="folder of the synthesis reports")
    parser.add_argument("--top", required=True)
    parser.add_argument("--lane", default="rft_lane", help="module of one lane")
    parser.add_argument("--tracks", required=True, type=int, help="tracks in the synthesized design")
    parser.add_argument("--lanes", required=True, type=int, help="lanes in the synthesized design")
    parser.add_argument("--budget", required=True, type=Path)
    args = parser.parse_args()

    try:
        for name in ("cells.txt", "results.txt", "paths.txt", "synth.log", "netlist.v"):
            if not (args.dir / name).is_file():
                raise ReportError(f"{args.dir / name} is missing")
        modules, hierarchy = parse_cells(args.dir / "cells.txt")
        results = parse_results(args.dir / "results.txt")
        paths = parse_paths(args.dir / "paths.txt")
        estimate_slack = parse_estimate(args.dir / "synth.log")
        budget = read_budget(args.budget)
        if args.top not in modules:
            raise ReportError(f"no section for the top {args.top}")

        total_cells = sum(hierarchy["cells"].values())
        if total_cells != int(results["cells"]):
            raise ReportError(f"cell counts disagree: {total_cells} by cell, {results['cells']} in the results")
        macros = {cell: count for cell, count in hierarchy["cells"].items() if is_macro(cell)}
        std_cells = total_cells - sum(macros.values())
        if hierarchical_std_cells(modules, args.top) != std_cells:
            raise ReportError("the module tree does not add up to the design total")

        if base_name(args.top) == args.lane:
            lane_instances = [args.top]
        else:
            lane_instances = []
            for child, count in modules[args.top]["submodules"].items():
                if base_name(child) == args.lane:
                    lane_instances += [child] * count
        if len(lane_instances) != args.lanes:
            raise ReportError(f"found {len(lane_instances)} instances of {args.lane}, expected {args.lanes}")

        totals = {}
        for lane in lane_instances:
            attribute(modules, budget, lane, None, totals)
        lane_cells = sum(totals.values())

        # Blocks outside the lanes whose module has a budget line of its own
        # (the servo demodulator) count whole, not per lane.
        block_totals = {}
        block_instances = {}
        if base_name(args.top) != args.lane:
            for child in modules[args.top]["submodules"]:
                line = budget_line_of(budget, child)
                if base_name(child) == args.lane or line is None:
                    continue
                for _ in range(modules[args.top]["submodules"][child]):
                    attribute(modules, budget, child, line, block_totals)
                block_instances.setdefault(line, []).append(child)
        overlap = set(totals) & set(block_totals) - {None}
        if overlap:
            names = ", ".join(budget[index][0] for index in sorted(overlap))
            raise ReportError(f"budget lines counted both inside and outside the lanes: {names}")
        block_cells = sum(block_totals.values())
        shared_cells = std_cells - lane_cells - block_cells
        netlist_instances = top_instances(args.dir / "netlist.v", args.top)
        block_instance_names = {}
        for line, children in block_instances.items():
            names = sorted(name for name, module in netlist_instances.items() if module in children)
            if not names:
                raise ReportError(f"no instance of {', '.join(children)} in the top of the netlist")
            block_instance_names[line] = names[0]
    except (ReportError, OSError, ValueError) as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 2

    lanes = args.lanes
    per_track = std_cells / args.tracks
    worst_slack = float(results["worst slack"]) if results["worst slack"] != "none" else float("nan")
    rows = []
    rows.append("Synthesis of %s, ASAP7 slow corner, 3.0 ns clock" % args.top)
    rows.append("")
    rows.append("%-48s %10s" % ("measure", "value"))
    rows.append("%-48s %10d" % ("cells, all", total_cells))
    rows.append("%-48s %10d" % ("standard cells", std_cells))
    rows.append("%-48s %10s" % ("registers", results.get("registers", "-")))
    rows.append("%-48s %10.0f" % ("standard cells per track (target 30,000)", per_track))
    rows.append("%-48s %10.1f" % ("setup slack by the layout estimate, ps", estimate_slack))
    rows.append("%-48s %10.1f" % ("worst setup slack, ideal clock, ps", worst_slack))
    rows.append("%-48s %10s" % ("total negative slack, ideal clock, ps", results["total negative slack"]))
    rows.append("")
    rows.append("%-48s %10s %10s %8s" % ("unit (mean of %d lanes)" % lanes, "cells", "budget", "share"))
    for index, (unit, _, cells) in enumerate(budget):
        if index not in totals:
            continue
        measured = totals[index] / lanes
        rows.append("%-48s %10.0f %10d %7.0f%%" % (unit, measured, cells, 100.0 * measured / cells))
    if None in totals:
        rows.append("%-48s %10.0f %10s" % ("lane cells in no budget line", totals[None] / lanes, "-"))
    rows.append("%-48s %10.0f %10s" % ("shared control and top, per lane", shared_cells / lanes, "-"))
    rows.append("")
    rows.append("%-48s %10s %10s %8s" % ("block outside the lanes (whole block)", "cells", "budget", "share"))
    block_rows = 0
    for index, (unit, _, cells) in enumerate(budget):
        if index in block_totals:
            measured = block_totals[index]
            rows.append("%-48s %10d %10d %7.0f%%" % (unit, measured, cells, 100.0 * measured / cells))
            worst, floor = block_worst_path(paths, block_instance_names[index])
            if worst:
                rows.append("%-48s %10.1f   %s -> %s" % ("  worst listed path, ideal clock, ps", worst[0], worst[1], worst[2]))
            else:
                rows.append("%-48s %10s" % ("  worst path, ideal clock", "above %.1f ps (none among the %d listed)" % (floor, len(paths))))
            block_rows += 1
    if not block_rows:
        rows.append("%-48s %10s" % ("(none in this build)", "-"))
    unused = [unit for index, (unit, _, _) in enumerate(budget) if index not in totals and index not in block_totals]
    if unused:
        rows.append("budget lines with no module in this build: " + ", ".join(unused))
    for index in sorted(block_instances):
        rows.append("")
        rows.append("%-48s %10s %10s" % ("modules of " + budget[index][0].lower(), "cells", "macros"))
        for depth, module, count, cells, macro_count in module_tree(modules, block_instances[index]):
            label = "  " * depth + module + (f" x{count}" if count > 1 else "")
            rows.append("%-48s %10d %10d" % (label, cells, macro_count))
    rows.append("")
    rows.append("%-48s %10s %10s" % ("modules of the first lane", "cells", "macros"))
    for depth, module, count, cells, macro_count in module_tree(modules, lane_instances[:1]):
        label = "  " * depth + module + (f" x{count}" if count > 1 else "")
        rows.append("%-48s %10d %10d" % (label, cells, macro_count))
    rows.append("")
    rows.append("%-48s %10s" % ("macro", "count"))
    for cell in sorted(macros):
        rows.append("%-48s %10d" % (cell, macros[cell]))
    if not macros:
        rows.append("%-48s %10s" % ("(none)", "-"))
    rows.append("")
    rows.append("five worst paths, ideal clock and wires by fan-out, lanes merged")
    rows.append("%9s %6s  %s" % ("slack ps", "lanes", "startpoint -> endpoint"))
    for slack, count, start, end in worst_paths(paths, 5):
        rows.append("%9.1f %6d  %s -> %s" % (slack, count, start, end))
    rows.append("")

    missed = []
    if per_track > CELLS_PER_TRACK_TARGET:
        missed.append("cells per track over 30,000")
    if estimate_slack < 0:
        missed.append("negative setup slack by the layout estimate")
    if math.isnan(worst_slack):
        missed.append("no worst setup slack with an ideal clock")
    elif worst_slack < 0:
        missed.append("negative worst setup slack with an ideal clock")
    rows.append("targets: " + ("met" if not missed else "MISSED (" + ", ".join(missed) + ")"))

    text = "\n".join(rows) + "\n"
    (args.dir / "summary.txt").write_text(text)
    sys.stdout.write(text)
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
