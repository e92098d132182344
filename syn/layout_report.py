#!/usr/bin/env python3
"""Summary of a layout run of the stock flow: cells, area, slack at each corner, routing, run time."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    values = json.loads(path.read_text())
    for key in keys:
        if key not in values:
            raise ReportError(f"{path}: no '{key}'")
    return values


def read_checks(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) == 3 and fields[0] in ("setup_slack", "hold_slack"):
            values[(fields[0], fields[1])] = float(fields[2])
        elif len(fields) == 2 and fields[0] in ("signal_nets", "unrouted_nets") and fields[1].isdigit():
            values[fields[0]] = int(fields[1])
        else:
            raise ReportError(f"{path}:{number}: line not understood: {line}")
    needed = [(kind, corner) for kind in ("setup_slack", "hold_slack") for corner in CORNERS]
    for key in needed + ["signal_nets", "unrouted_nets"]:
        if key not in values:
            raise ReportError(f"{path}: no {key}")
    return values


ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
ERROR = re.compile(r"^(\[ERROR [A-Z]+-\d+\]|Error:)")


def read_logs(logs):
    """Errors and wall-clock seconds of every stage log of the flow."""
    paths = sorted(logs.glob("*.log"))
    if not paths:
        raise ReportError(f"{logs} holds no stage log")
    errors = []
    seconds = 0.0
    for path in paths:
        timed = False
        for line in path.read_text(errors="replace").splitlines():
            if ERROR.match(line):
                errors.append(f"{path.name}: {line.strip()}")
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                timed = True
        if not timed:
            raise ReportError(f"{path}: no elapsed time, so the stage did not finish")
    return errors, seconds


HOLD_BUFFERS = re.compile(r"^\[INFO RSZ-0032\] Inserted (\d+) hold buffers")
NO_HOLD_VIOLATION = re.compile(r"^\[INFO RSZ-0033\] No hold violations found")
HOLD_REPAIR_LOGS = ("4_1_cts.log", "5_1_grt.log")


def read_hold_buffers(logs):
    """Hold buffers that each repair step inserted, by its log."""
    counts = {}
    for name in HOLD_REPAIR_LOGS:
        path = logs / name
        if not path.is_file():
            raise ReportError(f"{path} is missing")
        count = None
        for line in path.read_text(errors="replace").splitlines():
            match = HOLD_BUFFERS.match(line)
            if match:
                count = (count or 0) + int(match.group(1))
            elif NO_HOLD_VIOLATION.match(line):
                count = count or 0
        if count is None:
            raise ReportError(f"{path}: no line of the hold repair")
        counts[name] = count
    return counts


DERATE = re.compile(r"^\s*set_timing_derate\b")


def read_derates(results):
    """The timing derate lines of every SDC that the flow wrote, which must all agree.

    The first file, 1_2_yosys.sdc, is the flow's copy of the constraints. Any
    derate there must reach every later SDC, down to the one that the final
    report reads, because the hold repair and the final slack time against it.
    """
    source = results / "1_2_yosys.sdc"
    final = results / "6_1_fill.sdc"
    for path in (source, final):
        if not path.is_file():
            raise ReportError(f"{path} is missing")
    written = sorted(path for path in results.glob("*.sdc") if path != source)
    found = {path.name: [line.split() for line in path.read_text().splitlines() if DERATE.match(line)]
             for path in written}
    lines = found[final.name]
    for name, other in found.items():
        if other != lines:
            raise ReportError(f"{results}: the derates of {name} ({other}) differ from those of "
                              f"{final.name} ({lines})")
    if any(DERATE.match(line) for line in source.read_text().splitlines()) and not lines:
        raise ReportError(f"{results}: the constraints set a derate that no SDC of the flow holds")
    return [" ".join(line[1:]) for line in lines], len(written)


DRC_START = re.compile(r"^violation type: (.+)$")
DRC_DETAIL = re.compile(r"^\s+(srcs:|congestion information:|comment:)")
DRC_BOX = re.compile(r"^\s+bbox = \(\s*[-\d.]+,\s*[-\d.]+\s*\) - \(\s*[-\d.]+,\s*[-\d.]+\s*\) on Layer (\S+)$")


def read_drc(path):
    """Violations of the detailed router's report, counted by type and layer."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    counts = {}
    kind = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        start = DRC_START.match(line)
        box = DRC_BOX.match(line)
        if start:
            kind = start.group(1).strip()
        elif box and kind is not None:
            key = (kind, box.group(1))
            counts[key] = counts.get(key, 0) + 1
            kind = None
        elif not line.strip() or (DRC_DETAIL.match(line) and kind is not None):
            continue
        else:
            raise ReportError(f"{path}:{number}: line not understood: {line}")
    if kind is not None:
        raise ReportError(f"{path}: the last violation has no box")
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", required=True, type=Path, help="work folder of the flow")
    parser.add_argument("--design", required=True, help="platform/nickname/variant")
    parser.add_argument("--out", type=Path, help="where the summary is written as well")
    args = parser.parse_args()

    logs = args.flow / "logs" / args.design
    reports = args.flow / "reports" / args.design
    results = args.flow / "results" / args.design
    try:
        final = read_json(logs / "6_report.json", [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__area__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__core__area",
            "finish__design__instance__utilization",
        ])
        route = read_json(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        checks = read_checks(reports / "6_layout_checks.rpt")
        drc_counts = read_drc(reports / "5_route_drc.rpt")
        flow_errors, seconds = read_logs(logs)
        hold_buffers = read_hold_buffers(logs)
        derates, sdc_count = read_derates(results)
    except (ReportError, OSError, ValueError) as error:
        print(f"layout_report: {error}", file=sys.stderr)
        return 2
    if flow_errors:
        print("layout_report: the flow reported errors:", file=sys.stderr)
        for line in flow_errors[:20]:
            print(f"  {line}", file=sys.stderr)
        return 2

    drc_errors = int(route["detailedroute__route__drc_errors"])
    if sum(drc_counts.values()) != drc_errors:
        print(f"layout_report: the router's metrics give {drc_errors} violations and its report "
              f"{sum(drc_counts.values())}", file=sys.stderr)
        return 2
    rows = ["Layout of %s, ASAP7, 3.0 ns clock" % args.design.split("/")[1], ""]
    rows.append("%-44s %12s" % ("measure", "value"))
    rows.append("%-44s %12d" % ("standard cells with taps, without fill", final["finish__design__instance__count__stdcell"]))
    rows.append("%-44s %12d" % ("macros", final["finish__design__instance__count__macros"]))
    rows.append("%-44s %12.1f" % ("standard-cell area, um^2", final["finish__design__instance__area__stdcell"]))
    rows.append("%-44s %12.1f" % ("cell area with macros, um^2", final["finish__design__instance__area"]))
    rows.append("%-44s %12.1f" % ("core area, um^2", final["finish__design__core__area"]))
    rows.append("%-44s %11.1f%%" % ("utilization", 100.0 * final["finish__design__instance__utilization"]))
    for corner in CORNERS:
        rows.append("%-44s %12.1f" % (f"setup slack at {corner}, ps", checks[("setup_slack", corner)]))
        rows.append("%-44s %12.1f" % (f"hold slack at {corner}, ps", checks[("hold_slack", corner)]))
    rows.append("%-44s %12s" % (f"timing derate, all {sdc_count} SDCs of the flow", "; ".join(derates) or "none"))
    for name, count in hold_buffers.items():
        rows.append("%-44s %12d" % (f"hold buffers inserted, {name.split('.')[0]}", count))
    rows.append("%-44s %12d" % ("signal and clock nets", checks["signal_nets"]))
    rows.append("%-44s %12d" % ("nets without wires", checks["unrouted_nets"]))
    rows.append("%-44s %12d" % ("DRC violations after routing", drc_errors))
    for (kind, layer), count in sorted(drc_counts.items()):
        rows.append("%-44s %12d" % (f"  {kind} on {layer}", count))
    rows.append("%-44s %12.1f" % ("run time of the flow's stages, min", seconds / 60.0))
    rows.append("")

    missed = []
    if checks["unrouted_nets"]:
        missed.append("unrouted nets")
    if drc_errors:
        missed.append("DRC violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if checks[(f"{kind}_slack", corner)] < 0:
                missed.append(f"negative {kind} slack at {corner}")
    rows.append("targets: " + ("met" if not missed else "MISSED (" + ", ".join(missed) + ")"))

    text = "\n".join(rows) + "\n"
    if args.out:
        args.out.write_text(text)
    sys.stdout.write(text)
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
