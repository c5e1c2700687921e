#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
NUMBER = r"-?\d+(?:\.\d+)?"

# CORNER REPORT LINES
CORNER = re.compile(r"^corner (\w+)$")
GROUP = re.compile(r"^(max|min)_delay/(setup|hold) group (\S+)$")
TABLE_HEADER = re.compile(r"^\s*(Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")
ENDPOINT = re.compile(rf"^(\S+)(?: \(\S+\))?\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((MET|VIOLATED)\)$")
UNROUTED = re.compile(r"^unrouted nets (\d+)$")
NO_PATHS = re.compile(r"^No paths found\.$")


class ReportError(Exception):
    pass


def read_metrics(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: cannot parse: {error}") from error


def metric(metrics, path, key, kind=float):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return kind(metrics[key])


def read_corners(path):
    """Worst setup and hold slack of each corner, and the unrouted nets."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    slack = {}
    unrouted = None
    corner = check = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or TABLE_HEADER.match(line) or NO_PATHS.match(line):
            continue
        if match := CORNER.match(line):
            corner = match[1]
            check = None
        elif match := GROUP.match(line):
            if corner is None:
                raise ReportError(f"{path}:{number}: group before any corner")
            check = match[2]
        elif match := ENDPOINT.match(line):
            if check is None:
                raise ReportError(f"{path}:{number}: endpoint before any group")
            key = (corner, check)
            slack[key] = min(slack.get(key, float("inf")), float(match[4]))
        elif match := UNROUTED.match(line):
            unrouted = int(match[1])
        else:
            raise ReportError(f"{path}:{number}: cannot parse: {line.strip()}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} path at corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path}: no unrouted net count")
    return slack, unrouted


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().strip()


def read_unit(folder):
    unit = folder.name
    logs = folder / "logs" / PLATFORM / unit / "base"
    reports = folder / "reports" / PLATFORM / unit / "base"
    results = folder / "results" / PLATFORM / unit / "base"

    floorplan_path = logs / "2_1_floorplan.json"
    floorplan = read_metrics(floorplan_path)
    finish_path = logs / "6_report.json"
    finish = read_metrics(finish_path)
    route_path = logs / "5_2_route.json"
    route = read_metrics(route_path)
    slack, unrouted = read_corners(reports / "6_corners.rpt")

    drc_path = reports / "5_route_drc.rpt"
    if not drc_path.is_file():
        raise ReportError(f"{drc_path}: missing")
    drc = metric(route, route_path, "detailedroute__route__drc_errors", int)
    if drc == 0 and drc_path.read_text().strip():
        raise ReportError(f"{drc_path}: lists violations that the route metrics do not count")
    if not (results / "6_final.gds").is_file():
        raise ReportError(f"{results / '6_final.gds'}: missing")

    start = int(read_text(folder / "start"))
    end = int(read_text(folder / "end"))
    return {
        "unit": unit,
        "size": read_text(folder / "size") or "shipped",  # the unit's parameters, if any
        "synthesized": metric(floorplan, floorplan_path,
                              "floorplan__design__instance__count__stdcell", int),
        "cells": metric(finish, finish_path, "finish__design__instance__count__stdcell", int),
        "area": metric(finish, finish_path, "finish__design__instance__area"),
        "die": metric(finish, finish_path, "finish__design__die__area"),
        "macros": metric(finish, finish_path, "finish__design__instance__count__macros", int),
        "slack": slack,
        "drc": drc,
        "unrouted": unrouted,
        "equivalence": read_text(folder / "equiv" / "result"),
        "minutes": (end - start) / 60,
    }


def main():
    if len(sys.argv) < 2:
        print("usage: layout_report.py UNIT_FOLDER..", file=sys.stderr)
        return 2
    rows = []
    failed = False
    for folder in map(Path, sys.argv[1:]):
        try:
            rows.append(read_unit(folder))
        except ReportError as error:
            print(f"layout_report: {folder.name}: {error}", file=sys.stderr)
            failed = True

    print("| unit | size | cells synthesized | cells routed | area um2 | die um2 | macros "
          "| setup WC | hold WC | setup BC | hold BC | DRC | unrouted | equivalence | minutes |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|")
    for row in rows:
        slack = row["slack"]
        print(f"| {row['unit']} | {row['size']} | {row['synthesized']:,} | {row['cells']:,} | {row['area']:,.0f} | {row['die']:,.0f} "
              f"| {row['macros']} | {slack['WC', 'setup']:.1f} | {slack['WC', 'hold']:.1f} "
              f"| {slack['BC', 'setup']:.1f} | {slack['BC', 'hold']:.1f} | {row['drc']} "
              f"| {row['unrouted']} | {row['equivalence']} | {row['minutes']:.0f} |")
        problems = [f"{check} slack {value:.1f} ps at {corner}"
                    for (corner, check), value in slack.items() if value < 0]
        if row["drc"]:
            problems.append(f"{row['drc']} DRC violations")
        if row["unrouted"]:
            problems.append(f"{row['unrouted']} unrouted nets")
        if row["equivalence"] != "equal":
            problems.append(f"equivalence: {row['equivalence']}")
        for problem in problems:
            print(f"layout_report: {row['unit']}: {problem}", file=sys.stderr)
        failed = failed or bool(problems)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
