#!/usr/bin/env python3
"""Draw the lines of the RTL mutation campaign and pick each line's fault."""

import argparse
import os
import re
import subprocess
import sys

SEED = "425"
PER_CLASS = 15
TABLE_HEADER = (
    "# Deliberate test bugs: each row is a one-line fault, applied by dv/mutants/run.sh to a copy\n"
    "# of rtl/ and never to the product. Columns are tab-separated; a waiver goes in the last one.\n"
)
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "waiver"]

# Files left out besides the primitives: constant tables, whose lines hold no operator.
TABLE_FILES = {"rtl/atw_recip_table.v", "rtl/atw_setup_math_rom.v"}

# Unit testbench of each module that has one; the rest run a top-level test.
UNIT_TESTS = {
    "atw_sf_mul": "unit_setup_math",
    "atw_sf_add": "unit_setup_math",
    "atw_setup_math": "unit_setup_math",
    "atw_project": "unit_warp",
    "atw_warp_walk": "unit_warp",
    "atw_warp": "unit_warp",
    "atw_filter": "unit_filter",
    "atw_tcache_tag": "unit_tcache",
    "atw_tcache_queue": "unit_tcache",
    "atw_tcache_data": "unit_tcache",
    "atw_tcache": "unit_tcache",
}
DEFAULT_TEST = "frame_small@1"

# LENS CORRECTOR
# The corrector has a table of its own, drawn from its own file list. Rows are spread over its
# units, which take turns in this order within each class.
LDC_SEED = "425"
LDC_TABLE_HEADER = (
    "# Deliberate test bugs of the lens corrector: each row is a one-line fault, applied by\n"
    "# dv/mutants/run.sh to a copy of rtl/ and never to the product. A test named ldc:NAME@SEED\n"
    "# is a top-level corrector test. Columns are tab-separated; a waiver goes in the last one.\n"
)
LDC_UNITS = ["regs", "frame", "mesh", "cache", "fetch", "filter", "out"]
LDC_UNIT_OF = {"atw_ldc_async_fifo": "out"}  # name does not start with its unit
LDC_LEFT_OUT = {
    "rtl/atw_sync.v",
    "rtl/atw_ldc_top.v",
    "rtl/atw_ldc_vsync_sync.v",
    "rtl/atw_ldc_reset_bridge.v",
}
LDC_UNIT_TESTS = {"cache": "ldc-unit-cache"}
LDC_DEFAULT_TEST = "ldc:grid_16@1"

# Generate branches that the default build leaves out run on a parameter set that builds them.
# A branch that no parameter set of the tests builds is left out.
LDC_BRANCH_TESTS = {
    ("rtl/atw_ldc_mesh_rows.v", "gen_two_points"): "ldc:grid_16@1@w256",
    ("rtl/atw_ldc_mesh_rows.v", "gen_half_point"): "ldc:grid_16@1@w64",
    ("rtl/atw_ldc_regs.v", "gen_full"): None,
    ("rtl/atw_ldc_fetch.v", "gen_low_address"): None,
}

BLOCKS = {
    "engine": {
        "files": "rtl/atw.f",
        "macros": "rtl/macros.f",
        "left_out": TABLE_FILES,
        "table": "dv/mutants/mutants.tsv",
        "header": TABLE_HEADER,
        "seed": SEED,
        "prefix": "m",
    },
    "ldc": {
        "files": "rtl/ldc.f",
        "macros": "rtl/ldc_macros.f",
        "left_out": LDC_LEFT_OUT,
        "table": "dv/mutants/ldc_mutants.tsv",
        "header": LDC_TABLE_HEADER,
        "seed": LDC_SEED,
        "prefix": "l",
    },
}


def ldc_unit(path):
    module = os.path.splitext(os.path.basename(path))[0]
    if module in LDC_UNIT_OF:
        return LDC_UNIT_OF[module]
    for unit in LDC_UNITS:
        if module == "atw_ldc_" + unit or module.startswith("atw_ldc_%s_" % unit):
            return unit
    return None


def block_labels(path):
    """Labels of the named blocks around each line of a file, outermost first."""
    labels = []
    stack = []
    with open(path) as handle:
        for text in handle:
            labels.append([label for label in stack if label])
            for match in re.finditer(r"\bbegin\b(\s*:\s*(\w+))?|\bend\b", strip_comment(text)):
                if match.group(0).startswith("begin"):
                    stack.append(match.group(2))
                elif stack:
                    stack.pop()
    return labels


def unit_and_test(block, root, path, number):
    """Unit and test of a line, or None for a line that no test build elaborates."""
    module = os.path.splitext(os.path.basename(path))[0]
    if block != "ldc":
        return module, UNIT_TESTS.get(module, DEFAULT_TEST)
    unit = ldc_unit(path)
    test = LDC_UNIT_TESTS.get(unit, LDC_DEFAULT_TEST)
    for label in block_labels(os.path.join(root, path))[int(number) - 1]:
        if (path, label) in LDC_BRANCH_TESTS:
            test = LDC_BRANCH_TESTS[(path, label)]
    if test is None:
        return None
    return unit, test


# CLASSIFIER
# A name is control when one of its underscore-separated words is in this list, after the
# _reg and _next suffixes are removed.
CONTROL_WORDS = {
    "state", "valid", "ready", "count", "counter", "cnt", "level", "flag", "busy", "done",
    "pending", "full", "empty", "last", "first", "start", "stall", "advance", "take", "fire",
    "req", "request", "ack", "grant", "abort", "drain", "credit", "credits", "ptr", "pointer",
    "head", "tail", "issue", "issued", "outstanding", "inflight", "idle", "enable", "en",
    "armed", "arm", "hold", "rst", "reset", "free", "alloc", "retire", "phase", "step",
    "error", "err", "stale", "late", "irq", "hit", "miss", "wait", "lock", "locked", "kick",
    "go", "run", "running", "active", "commit", "accept", "accepted", "dropped", "overrun",
    "push", "pop", "latch", "epoch",
}

DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire|reg|integer|genvar|localparam|parameter|real|function|"
    r"task|module|endmodule|`include|`define|`ifdef|`ifndef|`else|`endif|`timescale)\b")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|casez|casex)\s*\(")
RESET_CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_n\s*\)")
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?([A-Za-z_][\w]*)\s*(\[[^=]*\])?\s*(<=|=)(?!=)")
CASE_ITEM = re.compile(r"^\s*[^:?]+:\s*(begin\s*)?([A-Za-z_]\w*)\s*(\[[^=]*\])?\s*(<=|=)(?!=)")
IDENTIFIER = re.compile(r"[A-Za-z_][\w]*")


def strip_comment(text):
    text = re.sub(r"/\*.*?\*/", "", text)
    return text.split("//", 1)[0].rstrip()


CONTROL_ENDINGS = ("valid", "ready", "last")


def is_control_name(name):
    name = re.sub(r"_(reg|next|q|d)$", "", name)
    words = name.lower().split("_")
    return any(word in CONTROL_WORDS or word.endswith(CONTROL_ENDINGS) for word in words)


def is_counter_or_toggle(target, code):
    """A register stepped by one or inverted from itself counts as control."""
    base = re.escape(re.sub(r"_next$", "_reg", target))
    step = r"\b%s\s*[-+]\s*(\d+'[bdh])?1\b" % base
    toggle = r"[!~]\s*%s\b" % base
    rhs = code.split("=", 1)[1]
    return bool(re.search(step, rhs) or re.search(toggle, rhs))


def classify(code):
    """Return (statement, control) for one line of code without comments."""
    if not code.strip() or DECLARATION.match(code) or code.lstrip().startswith("."):
        return False, False
    # Inverting a reset condition holds the block in reset, which every test sees at once.
    if RESET_CONDITION.match(code):
        return False, False
    condition = CONDITION.match(code)
    if condition:
        expression = code[condition.end():]
        return True, any(is_control_name(name) for name in IDENTIFIER.findall(expression))
    match = ASSIGNMENT.match(code) or CASE_ITEM.match(code)
    if match:
        target = match.group(2)
        if target in {"if", "else", "begin", "end", "for"}:
            return False, False
        return True, is_control_name(target) or is_counter_or_toggle(target, code)
    return False, False


# OPERATORS
# Each operator rewrites the first place in the line where it applies, outside comments.
def outside_brackets(code, start):
    return code[:start].count("[") == code[:start].count("]")


def replace_at(code, start, end, text):
    return code[:start] + text + code[end:]


def op_pattern(pattern, replacement, need_outside=False):
    regex = re.compile(pattern)

    def apply(code):
        for match in regex.finditer(code):
            if need_outside and not outside_brackets(code, match.start()):
                continue
            return replace_at(code, match.start(), match.end(), match.expand(replacement))
        return None

    return apply


def op_less_than(code):
    # A lone < is a comparison; <= on a statement line is a non-blocking assignment.
    for match in re.finditer(r"(?<![<=!])<(?![<=])", code):
        return replace_at(code, match.start(), match.end(), "<=")
    return None


def op_plus_one(code):
    # A sized one keeps its width where it can; 1'b1 becomes 2'd2.
    for match in re.finditer(r"\+ (?:(\d+)'[bdh])?1\b(?!')", code):
        width = match.group(1)
        if width is None:
            text = "+ 2"
        else:
            text = "+ %d'd2" % max(int(width), 2)
        return replace_at(code, match.start(), match.end(), text)
    return None


def op_minus(code):
    # Arithmetic on parameters alone only changes a width, so it is left out.
    constant = re.compile(r"^[A-Z0-9_']+$")
    for match in re.finditer(r"(\S+) - (\S+)", code):
        if not outside_brackets(code, match.start()):
            continue
        left = match.group(1).strip("({")
        right = match.group(2).strip(")}")
        if constant.match(left) and constant.match(right):
            continue
        start = match.start() + len(match.group(1))
        return replace_at(code, start, start + 3, " + ")
    return None


def op_not_removed(code):
    for match in re.finditer(r"!(?!=)|~(?![&|^])", code):
        return replace_at(code, match.start(), match.end(), "")
    return None


def op_bit_index(code):
    for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]", code):
        index = int(match.group(1))
        shifted = index - 1 if index > 0 else 1
        return replace_at(code, match.start(), match.end(), "[%d]" % shifted)
    return None


OPERATORS = [
    ("eq_to_ne", op_pattern(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", op_pattern(r"!=(?!=)", "==")),
    ("lt_to_le", op_less_than),
    ("ge_to_gt", op_pattern(r">=", ">")),
    ("and_to_or", op_pattern(r"&&", "||")),
    ("or_to_and", op_pattern(r"\|\|", "&&")),
    ("plus1_to_plus2", op_plus_one),
    ("minus_to_plus", op_minus),
    ("one_to_zero", op_pattern(r"1'b1", "1'b0")),
    ("zero_to_one", op_pattern(r"1'b0", "1'b1")),
    ("not_removed", op_not_removed),
    ("bit_index", op_bit_index),
]


LITERAL = re.compile(r"\d*'[sS]?[bdhoBDHO][0-9a-fA-F_xzXZ]+")
PARAMETER = re.compile(r"^[A-Z][A-Z0-9_]*$")


def is_elaboration_condition(code):
    """A condition on parameters alone, such as a generate branch or a depth guard."""
    condition = CONDITION.match(code)
    if not condition:
        return False
    expression = re.sub(r"\bbegin\b.*$", "", code[condition.end():])
    names = IDENTIFIER.findall(LITERAL.sub("", expression))
    return bool(names) and all(PARAMETER.match(name) for name in names)


def mutate(line):
    """First operator of the list that applies, as (name, new line), or None."""
    code = strip_comment(line)
    comment = line[len(code):]
    # Conditions on parameters alone are left out, because a fault there only selects another
    # build's generate branch or stops the build.
    if is_elaboration_condition(code):
        return None
    for name, operator in OPERATORS:
        new_code = operator(code)
        if new_code is not None and new_code != code:
            return name, new_code + comment
    return None


# CANDIDATES
def read_file_list(path):
    with open(path) as handle:
        return [entry.strip() for entry in handle if entry.strip() and not entry.startswith("+")]


def design_files(root, settings):
    primitives = set(read_file_list(os.path.join(root, "rtl/prims.f")))
    macros = set(read_file_list(os.path.join(root, settings["macros"])))
    left_out = primitives | macros | settings["left_out"]
    return [path for path in read_file_list(os.path.join(root, settings["files"]))
            if path not in left_out]


def candidates(root, files):
    lines = {"control": [], "data": []}
    for path in files:
        in_block_comment = False
        with open(os.path.join(root, path)) as handle:
            for number, text in enumerate(handle, start=1):
                text = text.rstrip("\n")
                if in_block_comment:
                    if "*/" not in text:
                        continue
                    in_block_comment = False
                    text = text.split("*/", 1)[1]
                if "/*" in text and "*/" not in text:
                    in_block_comment = True
                    text = text.split("/*", 1)[0]
                statement, control = classify(strip_comment(text))
                if statement:
                    lines["control" if control else "data"].append("%s:%d" % (path, number))
    return lines


def shuffled(entries, seed):
    """The entries in the order of shuf with a fixed random source."""
    command = "shuf --random-source=<(yes %s)" % seed
    result = subprocess.run(["bash", "-c", command], input="\n".join(entries) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


# TABLE
def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(path, header, rows):
    with open(path, "w") as handle:
        handle.write(header)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def class_queues(pool, kind, block, seed):
    """Shuffled candidates of one class: a single queue, or one per unit for the corrector."""
    if block != "ldc":
        return [("", iter(shuffled(pool[kind], seed + kind)))]
    by_unit = {unit: [] for unit in LDC_UNITS}
    for entry in pool[kind]:
        by_unit[ldc_unit(entry.rsplit(":", 1)[0])].append(entry)
    return [(unit, iter(shuffled(by_unit[unit], seed + kind + unit))) for unit in LDC_UNITS]


def next_pick(queue, block, root, taken):
    for entry in queue:
        path, number = entry.rsplit(":", 1)
        with open(os.path.join(root, path)) as handle:
            line = handle.read().split("\n")[int(number) - 1]
        mutation = mutate(line)
        if mutation is None or (path, line.strip()) in taken:
            continue
        unit_test = unit_and_test(block, root, path, number)
        if unit_test is None:
            continue
        return path, number, line, mutation, unit_test
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="engine")
    parser.add_argument("--table", help="table to extend (default: the block's own)")
    parser.add_argument("--seed", help="random source (default: the block's own)")
    parser.add_argument("--count", type=int, default=PER_CLASS, help="new rows per class")
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    args = parser.parse_args()

    root = args.root
    settings = BLOCKS[args.block]
    table = args.table or settings["table"]
    seed = args.seed or settings["seed"]
    files = design_files(root, settings)
    if args.block == "ldc":
        strays = [path for path in files if ldc_unit(path) is None]
        if strays:
            print("no unit for %s" % " ".join(strays), file=sys.stderr)
            return 1
    pool = candidates(root, files)
    if args.list:
        for kind in ("control", "data"):
            for entry in pool[kind]:
                print(kind, entry)
        return 0

    # Later draws continue down the same order and only add rows. Units take turns across
    # both classes, so the unit that follows the last row starts the next class.
    rows = read_table(table)
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind in ("control", "data"):
        queues = class_queues(pool, kind, args.block, seed)
        turn = len(rows) % len(queues)
        added = 0
        while added < args.count and queues:
            queue_unit, queue = queues[turn]
            pick = next_pick(queue, args.block, root, taken)
            if pick is None:
                if queue_unit:
                    print("no more %s lines in %s" % (kind, queue_unit), file=sys.stderr)
                del queues[turn]
                turn = turn % len(queues) if queues else 0
                continue
            path, number, line, (operator, new_line), (unit, test) = pick
            rows.append({
                "id": "%s%02d" % (settings["prefix"], next_id),
                "file": path,
                "line": number,
                "unit": unit,
                "class": kind,
                "operator": operator,
                "old": line.strip(),
                "new": new_line.strip(),
                "test": test,
                "waiver": "",
            })
            taken.add((path, line.strip()))
            next_id += 1
            added += 1
            turn = (turn + 1) % len(queues)
        if added < args.count:
            print("only %d %s lines could be drawn" % (added, kind), file=sys.stderr)
            return 1
    write_table(table, settings["header"], rows)
    print("%d rows in %s" % (len(rows), table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
