#!/usr/bin/env python3
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
SHOWN_PATHS = 10

# TIMING REPORT LINES
ENDPOINT = re.compile(rf"^Endpoint (\S+), slack ({NUMBER})$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (.+)$")
HEADER = re.compile(r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
LAUNCH = re.compile(rf"^\s+{NUMBER}\s+{NUMBER}\s+[a-z][a-z ]+$")
STAGE = re.compile(
    rf"^\s+{NUMBER}\s+{NUMBER} [v^]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+(\S+)(?: -> \S+)? \((\S+)\) \S+$"
)
ARRIVAL = re.compile(rf"^\s+({NUMBER})\s+arrival at (\S+) \((\S+)\)$")
REQUIRED = re.compile(rf"^\s+({NUMBER})\s+required$")
SLACK = re.compile(rf"^\s+({NUMBER})\s+slack \((\w+)\)$")
ENDPOINT_LINE = re.compile(rf"^Endpoint (\S+), slack ({NUMBER}), from (\S+)$")

# AREA REPORT LINES
CELLS_TOTAL = re.compile(rf"^\s+(\d+)\s+({NUMBER}) cells$")
CELL_KIND = re.compile(rf"^\s+(\d+)\s+({NUMBER})\s+(\S+)$")
PORTS = re.compile(r"^\s+\d+\s+- port(?: bit)?s$")
MODULE = re.compile(r"^=== (\S+) ===$")
AREA = re.compile(rf"^area ({NUMBER})$")
CHIP_AREA = re.compile(rf"^\s+Chip area for module '\\?(\S+)': ({NUMBER})$")
SEQUENTIAL_AREA = re.compile(rf"^\s+of which used for sequential elements: {NUMBER} \({NUMBER}%\)$")


class ReportError(Exception):
    pass


def report_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    lines = path.read_text().splitlines()
    return [(number, line) for number, line in enumerate(lines, 1)
            if line.strip() and not line.startswith("#")]


def unparsed(path, number, line):
    return ReportError(f"{path}:{number}: cannot parse: {line.strip()}")


def read_paths(path):
    """Full paths: endpoint, startpoint, slack and the number of cells."""
    paths = []
    current = None
    for number, line in report_lines(path):
        if match := ENDPOINT.match(line):
            current = {"end": match[1], "slack": float(match[2]), "start": None,
                       "depth": 0, "closed": False}
            paths.append(current)
        elif current is None:
            raise unparsed(path, number, line)
        elif match := STARTPOINT.match(line):
            current["start"] = match[1]
        elif HEADER.match(line) or LAUNCH.match(line) or REQUIRED.match(line):
            pass
        elif match := STAGE.match(line):
            if match[2] != "port" and " -> " in line:
                current["depth"] += 1
        elif ARRIVAL.match(line):
            pass
        elif match := SLACK.match(line):
            if abs(float(match[1]) - current["slack"]) > 0.1:
                raise ReportError(f"{path}:{number}: slack differs from its endpoint line")
            current["closed"] = True
        else:
            raise unparsed(path, number, line)
    if not paths:
        raise ReportError(f"{path}: no timed path")
    for entry in paths:
        if entry["start"] is None or not entry["closed"]:
            raise ReportError(f"{path}: path to {entry['end']} is cut short")
    return paths


def read_endpoints(path):
    endpoints = []
    for number, line in report_lines(path):
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise unparsed(path, number, line)
        endpoints.append({"end": match[1], "slack": float(match[2]), "start": match[3]})
    if not endpoints:
        raise ReportError(f"{path}: no endpoint")
    return endpoints


def read_cells(path):
    total = None
    kinds = 0
    module = None
    for number, line in report_lines(path):
        if match := MODULE.match(line):
            if module is not None:
                break
            module = match[1]
        elif PORTS.match(line):
            pass
        elif match := CELLS_TOTAL.match(line):
            total = (int(match[1]), float(match[2]))
        elif match := CELL_KIND.match(line):
            kinds += int(match[1])
        elif CHIP_AREA.match(line) or SEQUENTIAL_AREA.match(line):
            pass
        else:
            raise unparsed(path, number, line)
    if total is None:
        raise ReportError(f"{path}: no cell total")
    if kinds != total[0]:
        raise ReportError(f"{path}: cell kinds add up to {kinds}, not {total[0]}")
    return total


def read_area(path):
    lines = report_lines(path)
    if len(lines) != 1 or not AREA.match(lines[0][1]):
        raise ReportError(f"{path}: no design area")
    return float(AREA.match(lines[0][1])[1])


def main():
    if len(sys.argv) != 2:
        print("usage: timing_summary.py REPORT_DIR", file=sys.stderr)
        return 2
    folder = Path(sys.argv[1])
    try:
        paths = read_paths(folder / "timing.rpt")
        endpoints = read_endpoints(folder / "endpoints.rpt")
        cells, cell_area = read_cells(folder / "cells.rpt")
        area = read_area(folder / "area.rpt")
    except ReportError as error:
        print(f"timing_summary: {error}", file=sys.stderr)
        return 1

    worst = endpoints[0]
    if paths[0]["end"] != worst["end"] or abs(paths[0]["slack"] - worst["slack"]) > 0.1:
        print("timing_summary: the path and endpoint reports disagree on the worst path",
              file=sys.stderr)
        return 1
    depth = {entry["end"]: entry["depth"] for entry in paths}

    print(f"worst setup slack  {worst['slack']:.1f} ps")
    print(f"cells              {cells}")
    print(f"area               {area:.1f} um2")
    print()
    print(f"{'slack':>8} {'depth':>5}  start -> end")
    for entry in endpoints[:SHOWN_PATHS]:
        levels = depth.get(entry["end"])
        shown = f"{levels:5d}" if levels is not None else f"{'-':>5}"
        print(f"{entry['slack']:8.1f} {shown}  {entry['start']} -> {entry['end']}")

    if abs(cell_area - area) > 0.01 * area:
        print("timing_summary: cell and design area differ", file=sys.stderr)
        return 1
    if worst["slack"] < 0:
        failing = sum(1 for entry in endpoints if entry["slack"] < 0)
        listed = len(endpoints)
        print(f"timing_summary: setup fails at {failing} of the {listed} endpoints listed",
              file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
