#!/usr/bin/env python3
"""Line and branch coverage of the RTL, per unit, and the cover points of the bound checkers,
from merged Verilator coverage data."""

import argparse
import collections
import os
import re
import sys

RTL_FILE = re.compile(r"(?:^|/)(rtl/[^/]+\.v)$")
CHECKER_FILE = re.compile(r"(?:^|/)(rtl/chk/[^/]+\.sv)$")
POINT_TYPES = ("line", "branch", "expr", "toggle", "user")
PLAN_COVER = re.compile(r"``(c_[a-z0-9_]+)``")

# Files of each unit, by module name prefix; the first match wins.
UNITS = {
    "engine": [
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
    ],
    "ldc": [
        ("primitives", ("atw_fifo", "atw_skid", "atw_ram_sp", "atw_ram_1r1w", "atw_sync")),
        ("regs", ("atw_ldc_regs",)),
        ("frame", ("atw_ldc_frame",)),
        ("mesh", ("atw_ldc_mesh",)),
        ("cache", ("atw_ldc_cache",)),
        ("fetch", ("atw_ldc_fetch",)),
        ("filter", ("atw_ldc_filter",)),
        ("out", ("atw_ldc_out", "atw_ldc_async_fifo")),
        ("top", ("atw_ldc_top", "atw_ldc_vsync_sync", "atw_ldc_reset_bridge")),
    ],
}
BLOCK_NAMES = {"engine": "engine", "ldc": "lens corrector"}


def unit_of(path, block):
    name = os.path.splitext(os.path.basename(path))[0]
    for unit, prefixes in UNITS[block]:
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


class DataError(Exception):
    pass


def parse_record(text):
    """Fields and count of one point line, C '<fields>' COUNT."""
    if not text.startswith("C '") or "' " not in text:
        raise DataError("not a point")
    body, count = text.rsplit("' ", 1)
    if not count.isdigit():
        raise DataError("count %r is not a number" % count)
    fields = {}
    for item in body[3:].split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise DataError("field %r has no value" % item)
        key, value = item.split("\x02", 1)
        fields[key] = value
    for key in ("f", "l", "t"):
        if key not in fields:
            raise DataError("field %s missing" % key)
    if fields["t"] not in POINT_TYPES:
        raise DataError("unknown point type %r" % fields["t"])
    if not fields["l"].isdigit():
        raise DataError("line %r is not a number" % fields["l"])
    return fields, int(count)


def read_points(path):
    """RTL points merged over instances, key -> [count, span], the cover points of the
    checkers, (checker, name) -> [count, file, line], and the lines that did not parse."""
    points = {}
    covers = {}
    errors = []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            try:
                fields, count = parse_record(text)
            except DataError as error:
                errors.append("%s:%d: %s" % (path, number, error))
                continue
            line = int(fields["l"])

            # Cover properties of the bound checkers
            if fields["t"] == "user":
                match = CHECKER_FILE.search(fields["f"])
                if not match:
                    continue
                # The page names the module as specialized for each parameter set, so the
                # checker is taken from its file, which holds that module alone.
                name = fields.get("o", "")
                checker = os.path.splitext(os.path.basename(match.group(1)))[0]
                if not re.match(r"^c_\w+$", name):
                    errors.append("%s:%d: cover at %s:%d is not named c_NAME" % (
                        path, number, match.group(1), line))
                    continue
                entry = covers.setdefault((checker, name), [0, match.group(1), line])
                entry[0] += count
                continue

            match = RTL_FILE.search(fields["f"])
            if not match or fields["t"] not in ("line", "branch"):
                continue
            key = (match.group(1), line, fields.get("n", ""), fields["t"], fields.get("o", ""))
            entry = points.setdefault(key, [0, parse_span(fields.get("S"), line)])
            entry[0] += count
    return points, covers, errors


def read_plan(path):
    """Names of the cover points listed in the Cover points section of the test plan."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    names = []
    inside = False
    for index, text in enumerate(lines):
        underline = lines[index + 1] if index + 1 < len(lines) else ""
        heading = bool(text.strip()) and re.match(r"^-{3,}$", underline) is not None
        if heading:
            inside = text.strip() == "Cover points"
            continue
        if inside:
            names.extend(name for name in PLAN_COVER.findall(text) if name not in names)
    return names


def report_covers(covers, plan_path):
    """Prints every cover point with its count, returns the number of faults."""
    faults = 0
    planned = []
    if not os.path.exists(plan_path):
        print("coverage: test plan %s not found" % plan_path)
        faults += 1
    else:
        planned = read_plan(plan_path)
    if not planned:
        print("coverage: no cover points found in the test plan")
        faults += 1
    print()
    print("%-36s %-24s %10s" % ("cover point", "checker", "count"))
    for (checker, name), (count, _, _) in sorted(covers.items(), key=lambda item: item[0]):
        mark = ""
        if count == 0:
            mark = "  not reached"
            faults += 1
        elif name not in planned:
            mark = "  not in the test plan"
            faults += 1
        print("%-36s %-24s %10d%s" % (name, checker, count, mark))
    found = {name for _, name in covers}
    for name in planned:
        if name not in found:
            print("%-36s %-24s %10s  missing from the data" % (name, "", "-"))
            faults += 1
    names = [name for _, name in covers]
    for name in sorted({name for name in names if names.count(name) > 1}):
        print("coverage: cover point %s is named in more than one checker" % name)
        faults += 1
    hit = sum(1 for count, _, _ in covers.values() if count > 0)
    print("%d of %d cover points reached" % (hit, len(covers)))
    return faults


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


def excluded(exclusions, path, line, kind, used=None):
    for index, (file, low, high, what, _) in enumerate(exclusions):
        if file == path and low <= line <= high and what in (kind, "both"):
            if used is not None:
                used.add(index)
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
    parser.add_argument("--plan", required=True,
                        help="test plan whose Cover points section names the covers")
    parser.add_argument("--block", choices=sorted(UNITS), default="engine",
                        help="block whose units group the files")
    parser.add_argument("--summary", help="file for the block's one-line result")
    args = parser.parse_args()
    block = BLOCK_NAMES[args.block]

    points, covers, data_errors = read_points(args.data)
    for error in data_errors:
        print(error)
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
    used = set()
    for (path, line), counts in sorted(line_counts.items()):
        if excluded(exclusions, path, line, "line", used):
            continue
        files[path][1] += 1
        if min(counts) > 0:
            files[path][0] += 1
        else:
            uncovered.append("%s:%d line" % (path, line))
    for (path, line, column, kind, comment), (count, _) in sorted(points.items()):
        if kind != "branch" or excluded(exclusions, path, line, "branch", used):
            continue
        files[path][3] += 1
        if count > 0:
            files[path][2] += 1
        else:
            uncovered.append("%s:%d branch %s" % (path, line, comment))

    # An exclusion that matches no point no longer names what it was written for.
    stale = []
    for index, (file, low, high, what, _) in enumerate(exclusions):
        if index not in used:
            stale.append("coverage: exclusion %s:%d-%d %s matches no point of its kind" % (
                file, low, high, what))

    # REPORT
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    print("%s" % block)
    print("%-28s %16s %16s" % ("file", "line", "branch"))
    for path in sorted(files, key=lambda name: (unit_of(name, args.block), name)):
        sums = files[path]
        for index in range(4):
            units[unit_of(path, args.block)][index] += sums[index]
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
    print("%d exclusions applied" % len(used))
    for file, low, high, what, reason in exclusions:
        place = "%d" % low if low == high else "%d-%d" % (low, high)
        print("  %s:%s %s: %s" % (file, place, what, reason))

    if args.annotate:
        with open(args.annotate, "w") as handle:
            handle.write("\n".join(uncovered) + "\n")
        print("uncovered lines and branches listed in %s" % args.annotate)

    # COVER POINTS
    cover_faults = report_covers(covers, args.plan)

    status = 0
    for text in stale:
        print(text)
    if errors or stale:
        status = 1
    if data_errors:
        print("coverage: %d lines of %s did not parse" % (len(data_errors), args.data))
        status = 1
    if line_total < args.minimum or branch_total < args.minimum:
        verdict = "below %.0f%% (line %.1f%%, branch %.1f%%)" % (
            args.minimum, line_total, branch_total)
        status = 1
    else:
        verdict = "line %.1f%%, branch %.1f%%" % (line_total, branch_total)
    print("coverage: %s, %s" % (block, verdict))
    if cover_faults:
        print("coverage: %s, %d cover point faults" % (block, cover_faults))
        status = 1
    if args.summary:
        hit = sum(1 for count, _, _ in covers.values() if count > 0)
        with open(args.summary, "w") as handle:
            handle.write("coverage: %s, %s, %d of %d cover points reached%s\n" % (
                block, verdict, hit, len(covers), "" if status == 0 else ", FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
