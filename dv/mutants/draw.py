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


def mutate(line):
    """First operator of the list that applies, as (name, new line), or None."""
    code = strip_comment(line)
    comment = line[len(code):]
    for name, operator in OPERATORS:
        new_code = operator(code)
        if new_code is not None and new_code != code:
            return name, new_code + comment
    return None


# CANDIDATES
def read_file_list(path):
    with open(path) as handle:
        return [entry.strip() for entry in handle if entry.strip() and not entry.startswith("+")]


def candidates(root):
    primitives = set(read_file_list(os.path.join(root, "rtl/prims.f")))
    macros = set(read_file_list(os.path.join(root, "rtl/macros.f")))
    lines = {"control": [], "data": []}
    for path in read_file_list(os.path.join(root, "rtl/atw.f")):
        if path in primitives or path in macros or path in TABLE_FILES:
            continue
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


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write(TABLE_HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--count", type=int, default=PER_CLASS, help="new rows per class")
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    args = parser.parse_args()

    root = args.root
    pool = candidates(root)
    if args.list:
        for kind in ("control", "data"):
            for entry in pool[kind]:
                print(kind, entry)
        return 0

    # Later draws continue down the same order and only add rows.
    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind in ("control", "data"):
        added = 0
        for entry in shuffled(pool[kind], args.seed + kind):
            if added == args.count:
                break
            path, number = entry.rsplit(":", 1)
            with open(os.path.join(root, path)) as handle:
                line = handle.read().split("\n")[int(number) - 1]
            mutation = mutate(line)
            if mutation is None or (path, line.strip()) in taken:
                continue
            operator, new_line = mutation
            unit = os.path.splitext(os.path.basename(path))[0]
            rows.append({
                "id": "m%02d" % next_id,
                "file": path,
                "line": number,
                "unit": unit,
                "class": kind,
                "operator": operator,
                "old": line.strip(),
                "new": new_line.strip(),
                "test": UNIT_TESTS.get(unit, DEFAULT_TEST),
                "waiver": "",
            })
            taken.add((path, line.strip()))
            next_id += 1
            added += 1
        if added < args.count:
            print("only %d %s lines could be drawn" % (added, kind), file=sys.stderr)
            return 1
    write_table(args.table, rows)
    print("%d rows in %s" % (len(rows), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
