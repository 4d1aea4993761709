#!/usr/bin/env python3
"""Figures of the layouts of `make pnr`, from the flow's reports.

Each argument is the build folder of one top. The script fails on a missing
report or section, a line it cannot parse, a missing corner, a net left
unrouted, a router DRC violation or a negative slack.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def metrics(path):
    if not path.exists():
        raise ReportError(f"{path} is missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(values, key, path):
    if key not in values:
        raise ReportError(f"{path} has no {key}")
    return values[key]


def corner_slacks(path):
    """Worst slack of each corner and check, over all path groups."""
    if not path.exists():
        raise ReportError(f"{path} is missing")
    slacks = {}
    section = None
    for line in path.read_text().splitlines():
        line = line.strip()
        header = re.fullmatch(r"corner (\w+) (setup|hold)", line)
        if header:
            section = (header.group(1), header.group(2))
            slacks[section] = []
        elif not line or line.startswith("-") or re.fullmatch(r"Group\s+Slack", line):
            continue
        else:
            group = re.fullmatch(r"(\S+)\s+(-?\d+(\.\d+)?)", line)
            if not group or section is None:
                raise ReportError(f"{path}: cannot parse '{line}'")
            slacks[section].append(float(group.group(2)))
    worst = {}
    for corner in CORNERS:
        for check in CHECKS:
            if not slacks.get((corner, check)):
                raise ReportError(f"{path}: no {check} slack at corner {corner}")
            worst[corner, check] = min(slacks[corner, check])
    return worst


def report(folder):
    top = folder.name
    flow = folder / "flow"
    logs = flow / "logs" / "asap7" / top / "base"
    reports = flow / "reports" / "asap7" / top / "base"
    final = metrics(logs / "6_report.json")
    route = metrics(logs / "5_2_route.json")

    failures = []
    nets = metric(final, "finish__design__nets", logs / "6_report.json")
    routed = (metric(route, "detailedroute__route__net", logs / "5_2_route.json")
              + metric(route, "detailedroute__route__net__special", logs / "5_2_route.json"))
    if routed != nets:
        failures.append(f"{routed} of {nets} nets routed")
    drc = metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.exists():
        raise ReportError(f"{drc_report} is missing")
    if drc != 0 or drc_report.read_text().strip():
        failures.append(f"{drc} router DRC violations")

    slacks = corner_slacks(reports / "6_corner_slack.rpt")
    for (corner, check), slack in slacks.items():
        if slack < 0:
            failures.append(f"{check} slack {slack:.1f} ps at {corner}")

    area = metric(final, "finish__design__instance__area", logs / "6_report.json")
    utilization = metric(final, "finish__design__instance__utilization", logs / "6_report.json")
    cells = metric(final, "finish__design__instance__count__stdcell", logs / "6_report.json")
    macros = metric(final, "finish__design__instance__count__macros", logs / "6_report.json")
    die = metric(final, "finish__design__die__area", logs / "6_report.json")

    print(f"{top}: area {area:.0f} um2 in a die of {die:.0f} um2, utilization "
          f"{100 * utilization:.1f}%, {cells} standard cells, {macros} macros")
    print(f"{top}: {routed} of {nets} nets routed, {drc} router DRC violations")
    for corner in CORNERS:
        print(f"{top}: {corner} worst setup slack {slacks[corner, 'setup']:.1f} ps, "
              f"worst hold slack {slacks[corner, 'hold']:.1f} ps")
    for failure in failures:
        print(f"FAIL {top}: {failure}")
    return not failures


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_report.py BUILD_FOLDER...")
        return 2
    passed = True
    for argument in sys.argv[1:]:
        try:
            passed &= report(Path(argument))
        except ReportError as error:
            print(f"FAIL {Path(argument).name}: {error}")
            passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
