#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import os
import re
import sys

# Units by file name prefix, longest first
UNITS = [
    ("tk_uop_cache", "micro-op cache"),
    ("tk_uop_queue", "micro-op queue"),
    ("tk_icache", "instruction cache"),
    ("tk_ftq", "FTQ"),
    ("tk_aligner", "aligner"),
    ("tk_decode", "decoder"),
    ("tk_path", "path controller"),
    ("tk_regs", "registers"),
    ("tk_frontend", "top level"),
    ("tk_clock_gate", "wrappers"),
    ("tk_ram_1p", "wrappers"),
]


def unit_of(path):
    stem = os.path.basename(path)
    for prefix, unit in UNITS:
        if stem.startswith(prefix):
            return unit
    return stem


def design_path(path):
    at = path.rfind("rtl/")
    if at < 0 or (at > 0 and path[at - 1] != "/"):
        return None
    return path[at:]


def source_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(name):
    points = collections.Counter()
    spans = {}
    with open(name) as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            found = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not found:
                sys.exit(f"coverage: {name}:{number} cannot be parsed")
            fields = dict(item.split("\x02", 1) for item in found.group(1).split("\x01") if item)
            path = design_path(fields.get("f", ""))
            if path is None:
                continue
            kind = fields.get("t", "")
            if kind in ("line", "branch"):
                key = (kind, path, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            elif kind == "user":
                key = ("cover", path, int(fields["l"]), 0, fields.get("o", ""))
            elif kind == "covergroup":
                key = ("cover", path, int(fields["l"]), 0, fields.get("h", ""))
            else:
                sys.exit(f"coverage: {name}:{number} has a point of type {kind!r}, which the report does not know")
            points[key] += int(found.group(2))
            spans[key] = source_lines(fields.get("S", ""))
    return points, spans


def read_exclusions(name):
    rows = []
    with open(name) as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            parts = text.split("\t")
            if len(parts) != 4 or parts[0] not in ("file", "text", "branch", "cover") or not parts[3].strip():
                sys.exit(f"coverage: {name}:{number} is not KIND, FILES, PATTERN and REASON separated by tabs")
            kind, files, pattern, reason = parts
            rows.append({"kind": kind, "files": files, "pattern": pattern, "reason": reason,
                         "where": f"{name}:{number}", "regex": re.compile(pattern) if kind in ("text", "branch") else None,
                         "matched": 0})
    return rows


def excluded_by(key, rows, sources):
    kind, path, line, _, comment = key
    for row in rows:
        if not fnmatch.fnmatch(path, row["files"]):
            continue
        if row["kind"] == "file" and kind != "cover":
            return row
        if row["kind"] == "cover" and kind == "cover" and comment == row["pattern"]:
            return row
        if kind == "cover" or row["kind"] not in ("text", "branch"):
            continue
        lines = sources.setdefault(path, open(path).read().split("\n") if os.path.exists(path) else None)
        if lines is None:
            sys.exit(f"coverage: {path} is in the counts but not in the tree")
        text = lines[line - 1] if 0 < line <= len(lines) else ""
        if row["kind"] == "text" and row["regex"].search(text):
            return row
        if row["kind"] == "branch" and kind == "branch" and row["regex"].search(f"{comment}: {text.strip()}"):
            return row
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lines", type=float, required=True)
    parser.add_argument("--branches", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--missed", help="file listing every point not hit")
    parser.add_argument("data")
    options = parser.parse_args()

    points, spans = read_points(options.data)
    rows = read_exclusions(options.exclusions)
    if not any(key[0] == "line" for key in points):
        sys.exit(f"coverage: {options.data} holds no line of rtl/, so the runs were not built with coverage")

    # A source line counts once, as hit when a point that holds it was hit.
    sources = {}
    tally = collections.defaultdict(lambda: [0, 0, 0, 0, 0])  # lines hit, lines, branches hit, branches, excluded
    lines_hit = {}
    covers = []
    missed = []
    for key in sorted(points):
        kind, path, line, column, comment = key
        count = points[key]
        row = excluded_by(key, rows, sources)
        if row:
            row["matched"] += 1
        unit = unit_of(path)
        if kind == "cover":
            covers.append((path, comment, count, row))
            continue
        if row:
            tally[unit][4] += 1
            continue
        for number in spans[key] or {line}:
            lines_hit[(unit, path, number)] = lines_hit.get((unit, path, number), False) or count > 0
        if kind == "branch":
            tally[unit][3] += 1
            tally[unit][2] += count > 0
        if not count:
            missed.append(f"{path}:{line}:{column} {kind} {comment}")
    for (unit, _, _), hit in lines_hit.items():
        tally[unit][1] += 1
        tally[unit][0] += hit

    print(f"{'unit':<20} {'lines':>15} {'branches':>15} {'excluded':>9}")
    total = [0, 0, 0, 0, 0]
    for unit in sorted(tally):
        counts = tally[unit]
        total = [a + b for a, b in zip(total, counts)]
        print(f"{unit:<20} {counts[0]:>6}/{counts[1]:<5} {percent(counts[0], counts[1]):5.1f}%"
              f" {counts[2]:>6}/{counts[3]:<5} {percent(counts[2], counts[3]):5.1f}% {counts[4]:>9}")
    lines = percent(total[0], total[1])
    branches = percent(total[2], total[3])
    print(f"{'rtl/':<20} {total[0]:>6}/{total[1]:<5} {lines:5.1f}% {total[2]:>6}/{total[3]:<5} {branches:5.1f}% {total[4]:>9}")

    failed = []
    for path, name, count, row in covers:
        module = os.path.basename(path)[:-3]
        if row:
            print(f"cover {module}.{name}: excluded ({row['reason']})")
        elif count:
            print(f"cover {module}.{name}: hit {count}")
        else:
            print(f"cover {module}.{name}: MISSED")
            failed.append(f"cover point {module}.{name} was never hit")
    if not covers:
        failed.append("no cover point is in the counts, so the runs were not built with --coverage-user")

    for row in rows:
        print(f"excluded by {row['where']} ({row['kind']} {row['files']} {row['pattern']}): {row['matched']} points, {row['reason']}")
        if not row["matched"]:
            failed.append(f"{row['where']} matches no point, so the exclusions need refreshing")

    if options.missed:
        with open(options.missed, "w") as listing:
            listing.write("\n".join(missed) + "\n")
        print(f"points not hit: {len(missed)}, listed in {options.missed}")
    if lines < options.lines:
        failed.append(f"line coverage {lines:.1f}% is below {options.lines:g}%")
    if branches < options.branches:
        failed.append(f"branch coverage {branches:.1f}% is below {options.branches:g}%")
    for reason in failed:
        print(f"FAIL coverage: {reason}")
    print(f"coverage: lines {lines:.1f}% (target {options.lines:g}%), branches {branches:.1f}% (target {options.branches:g}%), "
          f"{sum(1 for c in covers if c[2])} of {len(covers)} cover points hit")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
