#!/usr/bin/env python3
"""Line and branch coverage of the RTL, per unit, from merged Verilator coverage data."""

import argparse
import collections
import os
import re
import sys

RTL_FILE = re.compile(r"(?:^|/)(rtl/[^/]+\.v)$")

# Files of each unit, by module name prefix; the first match wins.
UNITS = [
    ("primitives", ("atw_fifo", "atw_skid", "atw_ram_sp", "atw_ram_1r1w")),
    ("regs", ("atw_regs",)),
    ("sched", ("atw_sched",)),
    ("setup", ("atw_setup", "atw_sf_")),
    ("warp", ("atw_warp", "atw_project", "atw_recip_table")),
    ("tcache", ("atw_tcache",)),
    ("fetch", ("atw_fetch",)),
    ("filter", ("atw_filter",)),
    ("wr", ("atw_wr",)),
    ("top", ("atw_top",)),
]


def unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    for unit, prefixes in UNITS:
        if name.startswith(prefixes):
            return unit
    return "other"


def parse_span(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    """Points of the RTL, merged over instances: key -> [count, span]."""
    points = {}
    with open(path, errors="replace") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            body, count = text.rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if "\x02" in item)
            match = RTL_FILE.search(fields.get("f", ""))
            if not match or fields.get("t") not in ("line", "branch"):
                continue
            line = int(fields["l"])
            key = (match.group(1), line, fields.get("n", ""), fields["t"], fields.get("o", ""))
            entry = points.setdefault(key, [0, parse_span(fields.get("S"), line)])
            entry[0] += int(count)
    return points


def read_exclusions(path):
    """Entries FILE:LINE[-LINE] KIND REASON, with KIND line, branch or both."""
    exclusions = []
    errors = []
    if not path or not os.path.exists(path):
        return exclusions, errors
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(line|branch|both)\s+(.*)$", text)
            if not match or len(match.group(5).split()) < 3:
                errors.append("%s:%d: an exclusion needs a place, a kind and a reason" % (path, number))
                continue
            low = int(match.group(2))
            high = int(match.group(3) or low)
            exclusions.append((match.group(1), low, high, match.group(4), match.group(5)))
    return exclusions, errors


def excluded(exclusions, path, line, kind):
    for file, low, high, what, _ in exclusions:
        if file == path and low <= line <= high and what in (kind, "both"):
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage data")
    parser.add_argument("--exclusions")
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("--annotate", help="file for the list of uncovered lines and branches")
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions, errors = read_exclusions(args.exclusions)
    for error in errors:
        print(error)
    if not points:
        print("coverage: no RTL points in %s" % args.data)
        return 1

    # LINES
    # A source line is covered when every block that spans it ran.
    line_counts = collections.defaultdict(list)
    for (path, _, _, kind, _), (count, span) in points.items():
        if kind == "line":
            for line in span:
                line_counts[(path, line)].append(count)

    # SUMS PER FILE
    files = collections.defaultdict(lambda: [0, 0, 0, 0])  # lines hit, lines, arms hit, arms
    uncovered = []
    for (path, line), counts in sorted(line_counts.items()):
        if excluded(exclusions, path, line, "line"):
            continue
        files[path][1] += 1
        if min(counts) > 0:
            files[path][0] += 1
        else:
            uncovered.append("%s:%d line" % (path, line))
    for (path, line, column, kind, comment), (count, _) in sorted(points.items()):
        if kind != "branch" or excluded(exclusions, path, line, "branch"):
            continue
        files[path][3] += 1
        if count > 0:
            files[path][2] += 1
        else:
            uncovered.append("%s:%d branch %s" % (path, line, comment))

    # REPORT
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    print("%-28s %16s %16s" % ("file", "line", "branch"))
    for path in sorted(files, key=lambda name: (unit_of(name), name)):
        sums = files[path]
        for index in range(4):
            units[unit_of(path)][index] += sums[index]
            total[index] += sums[index]
        print("%-28s %6.1f%% %4d/%-4d %6.1f%% %4d/%-4d" % (
            path, percent(sums[0], sums[1]), sums[0], sums[1], percent(sums[2], sums[3]), sums[2],
            sums[3]))
    print()
    print("%-28s %16s %16s" % ("unit", "line", "branch"))
    for unit, sums in sorted(units.items()):
        print("%-28s %6.1f%% %4d/%-4d %6.1f%% %4d/%-4d" % (
            unit, percent(sums[0], sums[1]), sums[0], sums[1], percent(sums[2], sums[3]), sums[2],
            sums[3]))
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print("%-28s %6.1f%% %4d/%-4d %6.1f%% %4d/%-4d" % (
        "total", line_total, total[0], total[1], branch_total, total[2], total[3]))
    print("%d exclusions applied" % len(exclusions))

    if args.annotate:
        with open(args.annotate, "w") as handle:
            handle.write("\n".join(uncovered) + "\n")
        print("uncovered lines and branches listed in %s" % args.annotate)

    if errors:
        return 1
    if line_total < args.minimum or branch_total < args.minimum:
        print("coverage: below %.0f%% (line %.1f%%, branch %.1f%%)" % (
            args.minimum, line_total, branch_total))
        return 1
    print("coverage: line %.1f%%, branch %.1f%%" % (line_total, branch_total))
    return 0


if __name__ == "__main__":
    sys.exit(main())
