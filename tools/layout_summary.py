#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_signoff(path, corners):
    """Reads 6_signoff.rpt, which the final-report hook writes one figure a line."""
    figures = {}
    timing = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) == 2 and words[0] in ("cells", "macros", "signal_nets", "routed_nets"):
            figures[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] in ("area", "core_area"):
            figures[words[0]] = float(words[1])
        elif (len(words) == 8 and words[1] in ("setup", "hold") and words[2] == "worst"
              and words[4] == "total" and words[6] == "failing"):
            worst = None if words[3] == "none" else float(words[3])
            timing[(words[0], words[1])] = (worst, float(words[5]), int(words[7]))
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for name in ("cells", "macros", "area", "core_area", "signal_nets", "routed_nets"):
        if name not in figures:
            raise ReportError(f"{path}: no line for {name}")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in timing:
                raise ReportError(f"{path}: no {check} line for corner {corner}")
    return figures, timing


def count_route_violations(path):
    """Counts the violations in the router's DRC report; an empty report means none."""
    text = read_text(path)
    count = 0
    for number, line in enumerate(text.splitlines(), 1):
        stripped = line.strip()
        if not stripped:
            continue
        if stripped.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|bbox\s*=|comment:|#)", stripped):
            raise ReportError(f"{path}:{number}: cannot parse '{stripped}'")
    return count


def read_clocks(path):
    clocks = {}
    for match in re.finditer(r"create_clock -name (\S+) -period ([0-9.]+)", read_text(path)):
        clocks[match.group(1)] = float(match.group(2))
    if not clocks:
        raise ReportError(f"{path}: no clock")
    return clocks


def read_ports(netlist, top):
    """Lists the ports of the top module of the routed netlist, one name a bit."""
    text = read_text(netlist)
    module = re.search(r"^module\s+" + re.escape(top) + r"\b(.*?)^endmodule", text, re.M | re.S)
    if not module:
        raise ReportError(f"{netlist}: no module {top}")
    ports = {}
    for match in re.finditer(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?"
                             r"([^;]+);", module.group(1), re.M):
        direction, high, low, names = match.groups()
        for name in names.split(","):
            name = name.strip()
            if high is None:
                ports[name] = direction
            else:
                for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"{netlist}: no port declarations in module {top}")
    return ports


def read_port_constraints(path):
    """Collects, for every port of the final SDC, the clocks and kinds of its delays, and the
    exceptions that still name a port."""
    text = read_text(path).replace("\\\n", " ")
    delays = {}
    pattern = re.compile(r"^set_(input|output)_delay\s+\S+\s+-clock\s+\[get_clocks\s+\{(\S+)\}\]"
                         r"\s+(-min|-max)(?:\s+-add_delay)?\s+\[get_ports\s+\{(\S+)\}\]\s*$")
    for number, line in enumerate(text.splitlines(), 1):
        if not re.match(r"set_(input|output)_delay\b", line):
            continue
        match = pattern.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
        direction, clock, kind, port = match.groups()
        delays.setdefault(port, set()).add((direction, clock, kind))
    exceptions = [line.strip() for line in text.splitlines()
                  if re.match(r"set_(false_path|multicycle_path|max_delay|min_delay)\b", line)
                  and "get_ports" in line]
    return delays, exceptions


def check_ports(ports, constraints, clocks):
    """Returns the ports that lack a minimum or a maximum delay, and the exceptions on ports."""
    delays, exceptions = constraints
    missing = []
    for port, direction in sorted(ports.items()):
        if port in clocks:
            continue
        kinds = {kind for port_direction, _, kind in delays.get(port, set())
                 if port_direction == direction}
        if kinds != {"-min", "-max"}:
            missing.append(port)
    return missing, exceptions


def count_macros(netlist, macro_cells):
    pattern = re.compile(r"^\s*(" + "|".join(map(re.escape, macro_cells)) + r")\s+\S")
    return sum(1 for line in read_text(netlist).splitlines() if pattern.match(line))


def read_run_cost(log_dir):
    """Sums the elapsed time and takes the peak memory over the stage logs."""
    elapsed = 0.0
    peak_kb = 0
    stages = 0
    pattern = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
    for log in sorted(log_dir.glob("*.log")):
        for line in read_text(log).splitlines():
            match = pattern.search(line)
            if match:
                hours, minutes, seconds, memory = match.groups()
                elapsed += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
                peak_kb = max(peak_kb, int(memory))
                stages += 1
    if stages == 0:
        raise ReportError(f"{log_dir}: no stage log with a run time")
    return elapsed, peak_kb, stages


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", type=Path, required=True)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--flat-netlist", type=Path, required=True)
    parser.add_argument("--macro-cells", required=True)
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--top", help="top module, for the port check of the final SDC")
    parser.add_argument("--clock", action="append", default=[], metavar="NAME=PERIOD",
                        help="a clock and the period in ps that it must keep")
    args = parser.parse_args()
    corners = args.corners.split()
    required_clocks = {}
    for item in args.clock:
        name, _, period = item.partition("=")
        required_clocks[name] = float(period)
    if required_clocks and not args.top:
        parser.error("--clock needs --top")

    # Each source is read on its own, so that a flow that stopped early still shows the rest.
    errors = []

    def attempt(reader, *reader_args):
        try:
            return reader(*reader_args)
        except ReportError as error:
            errors.append(str(error))
            return None

    signoff = attempt(parse_signoff, args.reports / "6_signoff.rpt", corners)
    violations = attempt(count_route_violations, args.reports / "5_route_drc.rpt")
    clocks = attempt(read_clocks, args.results / "6_final.sdc")
    netlist_macros = attempt(count_macros, args.flat_netlist, args.macro_cells.split())
    cost = attempt(read_run_cost, args.logs)
    ports = constraints = None
    if required_clocks:
        ports = attempt(read_ports, args.results / "6_final.v", args.top)
        constraints = attempt(read_port_constraints, args.results / "6_final.sdc")

    rows = []
    failed = []

    def row(name, value, needed="", passed=None):
        if value is None:
            value, passed = "missing", False
        result = "" if passed is None else ("pass" if passed else "FAIL")
        if passed is False:
            failed.append(name)
        rows.append((name, value, needed, result))

    figures, timing = signoff if signoff else ({}, {})
    row("cells", f"{figures['cells']:,}" if figures else None)
    row("cell area (um2)", f"{figures['area']:,.1f}" if figures else None)
    if figures and netlist_macros is not None:
        row("macros", f"{figures['macros']}", f"{netlist_macros} as synthesized",
            figures["macros"] == netlist_macros)
    else:
        row("macros", None)
    row("utilisation",
        f"{100 * figures['area'] / figures['core_area']:.1f} %" if figures else None)
    for clock, period in sorted((clocks or {}).items()):
        if clock in required_clocks:
            row(f"{clock} period (ps)", f"{period:g}", f"{required_clocks[clock]:g}",
                period == required_clocks[clock])
        else:
            row(f"{clock} period (ps)", f"{period:g}")
    for clock in sorted(set(required_clocks) - set(clocks or {})):
        row(f"{clock} period (ps)", None, f"{required_clocks[clock]:g}")
    if required_clocks:
        if ports is not None and constraints is not None:
            missing, exceptions = check_ports(ports, constraints, required_clocks)
            timed = len(ports) - len(set(required_clocks) & set(ports))
            row("ports with min and max delay", f"{timed - len(missing)} of {timed}", "all",
                not missing and timed > 0)
            row("exceptions on ports", f"{len(exceptions)}", "0", not exceptions)
            for port in missing[:10]:
                print(f"pnr: port {port} lacks a minimum or maximum delay", file=sys.stderr)
            for line in exceptions:
                print(f"pnr: exception left on a port: {line}", file=sys.stderr)
        else:
            row("ports with min and max delay", None, "all")
    for corner in corners:
        if not timing:
            row(f"WNS {corner} (ps)", None, ">= 0")
            row(f"TNS {corner} (ps)", None, "0")
            row(f"worst hold slack {corner} (ps)", None, ">= 0")
            continue
        worst, total, failing = timing[(corner, "setup")]
        row(f"WNS {corner} (ps)", "none" if worst is None else f"{worst:.1f}", ">= 0",
            worst is not None and worst >= 0)
        row(f"TNS {corner} (ps)", f"{total:.1f} ({failing} ends)", "0", failing == 0)
        worst, total, failing = timing[(corner, "hold")]
        row(f"worst hold slack {corner} (ps)", "none" if worst is None else f"{worst:.1f}",
            ">= 0", worst is not None and worst >= 0)
    if figures:
        row("routed nets", f"{figures['routed_nets']:,} of {figures['signal_nets']:,}", "all",
            figures["routed_nets"] == figures["signal_nets"] and figures["signal_nets"] > 0)
    else:
        row("routed nets", None, "all")
    row("router DRC violations", None if violations is None else f"{violations}", "0",
        violations == 0)
    if cost:
        elapsed, peak_kb, stages = cost
        row("flow run time", f"{elapsed / 60:.1f} min over {stages} stages")
        row("flow peak memory", f"{peak_kb / 1024 / 1024:.1f} GB")

    header = ("figure", "value", "needed", "result")
    widths = [max(len(line[i]) for line in rows + [header]) for i in range(4)]
    for line in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())

    for error in errors:
        print(f"pnr: {error}", file=sys.stderr)
    if failed:
        print(f"pnr: FAIL, {', '.join(failed)}", file=sys.stderr)
        return 1
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
