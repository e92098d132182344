#!/usr/bin/env python3
"""Summary of a layout run of the stock flow: cells, area, slack at each corner, routing."""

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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", required=True, type=Path, help="work folder of the flow")
    parser.add_argument("--design", required=True, help="platform/nickname/variant")
    parser.add_argument("--out", type=Path, help="where the summary is written as well")
    args = parser.parse_args()

    logs = args.flow / "logs" / args.design
    reports = args.flow / "reports" / args.design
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
        drc_report = reports / "5_route_drc.rpt"
        if not drc_report.is_file():
            raise ReportError(f"{drc_report} is missing")
    except (ReportError, OSError, ValueError) as error:
        print(f"layout_report: {error}", file=sys.stderr)
        return 2

    drc_errors = int(route["detailedroute__route__drc_errors"])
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
    rows.append("%-44s %12d" % ("signal and clock nets", checks["signal_nets"]))
    rows.append("%-44s %12d" % ("nets without wires", checks["unrouted_nets"]))
    rows.append("%-44s %12d" % ("DRC violations after routing", drc_errors))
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
