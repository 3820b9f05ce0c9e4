#!/usr/bin/env python3
"""Print one line per layout run from the flow's reports and fail on a miss."""

import json
import math
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error


def metric(metrics, key, path, kind=float):
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    value = metrics[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)) or value != value:
        raise ReportError(f"{path}: {key} is '{value}', not a number")
    if kind is int and value != int(value):
        raise ReportError(f"{path}: {key} is {value}, not a count")
    return kind(value)


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        try:
            if len(words) == 3 and words[0] in ("setup", "hold") and words[1] in CORNERS:
                slack = float(words[2])
                if not math.isfinite(slack):
                    raise ValueError(line)
                figures[(words[0], words[1])] = slack
            elif len(words) == 2 and words[0] in ("nets", "unrouted"):
                figures[words[0]] = int(words[1])
            else:
                raise ValueError(line)
        except ValueError as error:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'") from error
    needed = [(check, corner) for check in ("setup", "hold") for corner in CORNERS]
    needed += ["nets", "unrouted"]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path} has no line for {key}")
    return figures


def read_synthesis_cells(folder):
    stats = sorted(folder.glob("*.stat"))
    if len(stats) != 1:
        raise ReportError(f"{folder} holds {len(stats)} cell statistics, not one")
    path = stats[0]
    top = f"=== {path.stem} ==="
    in_top = False
    for line in path.read_text().splitlines():
        words = line.split()
        if line.strip().startswith("==="):
            in_top = line.strip() == top
        elif in_top and len(words) == 3 and words[2] == "cells":
            try:
                return int(words[0])
            except ValueError as error:
                raise ReportError(f"{path}: cannot parse '{line}'") from error
    raise ReportError(f"{path} has no cell count of {path.stem}")


def read_commit(path):
    if not path.is_file():
        raise ReportError(f"missing record {path}")
    words = path.read_text().split()
    if len(words) != 1:
        raise ReportError(f"{path}: cannot parse '{path.read_text().strip()}'")
    return words[0]


def summarize(build, run):
    flow = build / "flow"
    logs = flow / "logs" / "asap7" / "erh" / run
    reports = flow / "reports" / "asap7" / "erh" / run
    floorplan_path = logs / "2_1_floorplan.json"
    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    floorplan = read_metrics(floorplan_path)
    finish = read_metrics(finish_path)
    route = read_metrics(route_path)
    signoff = read_signoff(reports / "6_signoff.rpt")

    netlist_cells = metric(floorplan, "floorplan__design__instance__count__stdcell", floorplan_path, int)
    cells = metric(finish, "finish__design__instance__count__stdcell", finish_path, int)
    macros = metric(finish, "finish__design__instance__count__macros", finish_path, int)
    area = metric(finish, "finish__design__instance__area", finish_path)
    drc = metric(route, "detailedroute__route__drc_errors", route_path, int)
    equivalent = (build / run / "equiv.pass").is_file()
    commit = read_commit(build / run / "commit")
    synthesis_cells = read_synthesis_cells(build / run)

    misses = []
    for check in ("setup", "hold"):
        for corner in CORNERS:
            if signoff[(check, corner)] < 0:
                misses.append(f"{check} {corner}")
    if drc:
        misses.append("drc")
    if signoff["unrouted"]:
        misses.append("unrouted")
    if not equivalent:
        misses.append("equivalence")
    if commit.endswith("-uncommitted"):
        misses.append("uncommitted sources")

    line = (
        f"{run:14s} {commit} synthesis {synthesis_cells:6d} cells {netlist_cells:6d} placed {cells:6d} macros {macros:3d} area {area:9.1f} um2"
        f" setup WC {signoff[('setup', 'WC')]:8.1f} BC {signoff[('setup', 'BC')]:8.1f}"
        f" hold WC {signoff[('hold', 'WC')]:7.1f} BC {signoff[('hold', 'BC')]:7.1f} ps"
        f" drc {drc} unrouted {signoff['unrouted']}/{signoff['nets']}"
        f" equivalence {'pass' if equivalent else 'not proven'}"
    )
    return line, misses


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py BUILD_DIR RUN...", file=sys.stderr)
        return 2
    build = Path(sys.argv[1])
    failed = 0
    for run in sys.argv[2:]:
        try:
            line, misses = summarize(build, run)
        except ReportError as error:
            route_path = build / "flow" / "logs" / "asap7" / "erh" / run / "5_2_route.json"
            routed = ""
            try:
                drc = metric(read_metrics(route_path), "detailedroute__route__drc_errors", route_path, int)
                routed = f"drc {drc} after routing, "
            except ReportError:
                pass
            print(f"{run:14s} no result: {routed}{error}")
            failed += 1
            continue
        if misses:
            failed += 1
            line += "  MISSED " + ", ".join(misses)
        print(line)
    print(f"{len(sys.argv) - 2 - failed} of {len(sys.argv) - 2} runs met every check")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
