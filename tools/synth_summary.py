#!/usr/bin/env python3
import argparse
import collections
import re
import sys

SEQUENTIAL = re.compile(r"^(DFF|DHL|DLL|SDF|ICG)")
MACRO = re.compile(r"^fake(ram|regfile)_\d+x\d+$")
MEMORY_LIMIT_BITS = 4096


class Failure(Exception):
    pass


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError as error:
        raise Failure(f"missing report {path}: {error.strerror}")


# CELL USAGE BY MODULE
def parse_cell_usage(text):
    modules = {}
    name = None
    for line in text.splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            name = header.group(1)
            modules[name] = {"cells": 0, "area": 0.0, "usage": {}}
            continue
        if name is None:
            continue
        total = re.match(r"^\s+(\d+)\s+([\d.]+) cells$", line)
        if total:
            modules[name]["cells"] = int(total.group(1))
            modules[name]["area"] = float(total.group(2))
            continue
        usage = re.match(r"^\s+(\d+)\s+([\d.]+|-)\s+(\S+)$", line)
        if usage and usage.group(3) not in ("ports", "bits"):
            area = 0.0 if usage.group(2) == "-" else float(usage.group(2))
            modules[name]["usage"][usage.group(3)] = (int(usage.group(1)), area)
    return modules


def unit_figures(module):
    flops = sum(count for cell, (count, _) in module["usage"].items() if SEQUENTIAL.match(cell))
    macros = {cell: count for cell, (count, _) in module["usage"].items() if MACRO.match(cell)}
    macro_area = sum(area for cell, (_, area) in module["usage"].items() if MACRO.match(cell))
    return flops, macros, macro_area


# EXPECTED MACROS
# Every array takes the first row of the Memories table whose build column matches the build,
# either a list of parameter values or "every build". A table without that column has one row
# per array, which is taken for every build.
def build_matches(condition, build):
    if condition in ("every build", "every other build"):
        return True
    pairs = [re.fullmatch(r"(\w+) (\S+)", part.strip()) for part in condition.split(",")]
    if not all(pairs):
        raise Failure(f"unparsed build in the Memories table: {condition}")
    for pair in pairs:
        if pair.group(1) not in build:
            raise Failure(f"the synthesized build does not set {pair.group(1)}")
    return all(build[pair.group(1)] == pair.group(2) for pair in pairs)


def expected_macros(specification, parameters):
    text = read(specification)
    section = re.search(r"\nMemories\n-+\n(.*?)\n\S[^\n]*\n-+\n", text, re.S)
    if not section:
        raise Failure(f"no Memories section in {specification}")
    lines = section.group(1).splitlines()
    borders = [index for index, line in enumerate(lines) if re.fullmatch(r"=+( +=+)+", line)]
    if len(borders) < 3:
        raise Failure("no table in the Memories section")
    spans = [match.start() for match in re.finditer(r"=+", lines[borders[0]])] + [None]

    def cells(line):
        return [line[start:end].strip() for start, end in zip(spans, spans[1:])]

    header = cells(lines[borders[0] + 1])
    build = dict(pair.split("=", 1) for pair in parameters.split())
    chosen = {}
    for line in lines[borders[1] + 1:borders[2]]:
        row = dict(zip(header, cells(line)))
        if not row.get("array") or "macros" not in row:
            raise Failure(f"unparsed row of the Memories table: {line.strip()}")
        if row["array"] not in chosen:
            chosen[row["array"]] = None
        if chosen[row["array"]] is None and build_matches(row.get("build", "every build"), build):
            chosen[row["array"]] = row["macros"]
    expected = collections.Counter()
    for array, macros in chosen.items():
        if macros is None:
            raise Failure(f"no row of the Memories table gives {array} for {parameters}")
        counts = re.findall(r"(\d+) x (fake(?:ram|regfile)_\d+x\d+)", macros)
        if not counts:
            raise Failure(f"unparsed macros of {array} in the Memories table: {macros}")
        for count, macro in counts:
            expected[macro] += int(count)
    return expected


# FLOP GROUPS
def flop_groups(netlist_text):
    groups = collections.Counter()
    for match in re.finditer(r"^\s*((?:DFF|DHL|DLL|SDF)\S*)\s+\\?(\S+)\s*\(", netlist_text, re.M):
        name = match.group(2).split("$")[0]
        name = re.sub(r"(\[[^\]]*\])+$", "", name)
        groups[name] += 1
    return groups


# PATHS
def parse_paths(text):
    paths = []
    for block in re.split(r"\n(?=Endpoint )", text.strip()):
        head = re.match(r"Endpoint (\S+), slack (-?[\d.]+)\nStartpoint (\S+),", block)
        if not head:
            continue
        cells = re.findall(r"^\s+[\d.]+\s+[\d.]+ [v^]\s+\d+.*\((\S+)\)", block, re.M)
        arrival = re.search(r"^\s+([\d.]+)\s+arrival", block, re.M)
        paths.append({
            "end": head.group(1),
            "slack": float(head.group(2)),
            "start": head.group(3),
            "depth": max(len(cells) - 1, 0),
            "arrival": float(arrival.group(1)) if arrival else float("nan"),
        })
    return paths


def unit_of(pin, instances):
    instance = pin.split("/")[0] if "/" in pin else ""
    return instances.get(instance, "atw_top")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--specification", required=True)
    parser.add_argument("--units", required=True, help="instance=module pairs")
    parser.add_argument("--parameters", default="", help="NAME=value pairs of the build")
    arguments = parser.parse_args()

    out = arguments.dir
    instances = dict(pair.split("=") for pair in arguments.units.split())
    lines = []
    failures = []

    def emit(text=""):
        lines.append(text)

    try:
        results = read(f"{out}/results.rpt")
        log = read(f"{out}/synth.log")
        modules = parse_cell_usage(read(f"{out}/cells.rpt"))
        paths = parse_paths(read(f"{out}/paths.rpt"))
        endpoints = read(f"{out}/endpoints.rpt")
        pin_loads = read(f"{out}/endpoints_pin_loads.rpt")
        groups = flop_groups(read(f"{out}/{arguments.top}.flat.v"))
        expected = expected_macros(arguments.specification, arguments.parameters)
    except Failure as error:
        print(f"synth summary: FAIL: {error}", file=sys.stderr)
        return 1

    # TOTALS
    figures = dict(re.findall(r"^(cells|registers|area) (\S+)$", results, re.M))
    worst = re.search(r"^worst slack (\S+)$", results, re.M)
    total_negative = re.search(r"^total negative slack (\S+)$", results, re.M)
    estimate = re.search(r"\[FLOW-040\] (.*)$", log, re.M)
    hierarchy = modules.get("design hierarchy")
    for name, found in (("cells", "cells" in figures), ("registers", "registers" in figures),
                        ("area", "area" in figures), ("worst slack", worst),
                        ("total negative slack", total_negative),
                        ("layout estimate", estimate), ("design hierarchy", hierarchy),
                        ("paths", paths),
                        ("pin-load endpoints", re.search(r"^Endpoint .*slack", pin_loads, re.M))):
        if not found:
            failures.append(f"missing section: {name}")
    if failures:
        for failure in failures:
            print(f"synth summary: FAIL: {failure}", file=sys.stderr)
        return 1

    emit("TOTALS")
    emit(f"  cells {figures['cells']}, flops {figures['registers']}, area {figures['area']} um2")
    _, top_macros, macro_area = unit_figures(hierarchy)
    emit(f"  macros {sum(top_macros.values())}, macro area {macro_area:.1f} um2")
    emit("")

    # UNITS
    emit("UNITS")
    emit(f"  {'unit':<12}{'cells':>9}{'flops':>9}{'area um2':>11}{'logic um2':>11}  macros")
    for instance, module in instances.items():
        entry = modules.get(module)
        if entry is None:
            failures.append(f"unit {module} missing from the cell usage report")
            continue
        flops, macros, unit_macro_area = unit_figures(entry)
        macro_text = ", ".join(f"{count} x {name}" for name, count in sorted(macros.items()))
        emit(f"  {module:<12}{entry['cells']:>9}{flops:>9}{entry['area']:>11.1f}"
             f"{entry['area'] - unit_macro_area:>11.1f}  {macro_text or '-'}")
    top = modules.get(arguments.top)
    if top:
        flops, _, _ = unit_figures(top)
        emit(f"  {'(top glue)':<12}{top['cells'] - len(instances):>9}{flops:>9}{top['area']:>11.1f}")
    emit("")

    # MACROS
    emit(f"MACROS (build: {arguments.parameters or 'no parameters set'})")
    found = collections.Counter(top_macros)
    for macro in sorted(set(expected) | set(found)):
        status = "ok" if expected[macro] == found[macro] else "MISMATCH"
        emit(f"  {macro:<20} expected {expected[macro]:>3}  found {found[macro]:>3}  {status}")
        if status != "ok":
            failures.append(f"{macro}: expected {expected[macro]}, found {found[macro]}")
    emit("")

    # FLOP GROUPS
    emit(f"FLOP GROUPS (largest, limit {MEMORY_LIMIT_BITS} bits)")
    for name, count in groups.most_common(12):
        emit(f"  {count:>6}  {name}")
        if count > MEMORY_LIMIT_BITS:
            failures.append(f"flop group {name} holds {count} bits")
    if sum(groups.values()) != int(figures["registers"]):
        failures.append(f"flat netlist has {sum(groups.values())} flops, "
                        f"results report {figures['registers']}")
    emit("")

    # SLACK
    slacks = [(match.group(1), float(match.group(2))) for match in
              re.finditer(r"^Endpoint (\S+), slack (-?[\d.]+)", endpoints, re.M)]
    failing = collections.Counter(unit_of(end, instances) for end, slack in slacks if slack < 0)
    listed = len(slacks)
    emit("SLACK")
    emit(f"  layout estimate: {estimate.group(1)}")
    emit(f"  timing report (ideal clock, fan-out wires, no repair): worst {worst.group(1)} ps,"
         f" total negative {total_negative.group(1)} ps")
    pin_load_worst = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)", pin_loads, re.M)
    emit(f"  timing report (ideal clock, pin loads only): worst {pin_load_worst.group(2)} ps"
         f" at {pin_load_worst.group(1)}")
    more = "+" if slacks and slacks[-1][1] < 0 else ""
    emit(f"  failing endpoints {sum(failing.values())}{more} of {listed} listed: " +
         (", ".join(f"{unit} {count}" for unit, count in failing.most_common()) or "none"))
    emit("")

    # WORST PATHS
    emit("WORST PATHS (by unit)")
    by_unit = collections.defaultdict(list)
    for path in paths:
        by_unit[unit_of(path["end"], instances)].append(path)
    for unit in sorted(by_unit, key=lambda name: min(p["slack"] for p in by_unit[name])):
        emit(f"  {unit}")
        for path in by_unit[unit]:
            emit(f"    {path['slack']:>7.1f} ps  depth {path['depth']:>2}  "
                 f"{path['start'].rsplit('/', 1)[0]} -> {path['end'].rsplit('/', 1)[0]}")
    emit("")

    emit("CHECKS")
    if failures:
        for failure in failures:
            emit(f"  FAIL {failure}")
    else:
        emit("  PASS macros match the Memories table, no flop group over the limit")

    text = "\n".join(lines) + "\n"
    with open(f"{out}/summary.rpt", "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
