#!/usr/bin/env python3
"""Draws RTL lines with shuf and appends one planned mutant per line to the table."""

import argparse
import glob
import os
import re
import subprocess
import sys
import tempfile

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "class", "test", "state", "note"]
HEADER = """\
# Mutants: deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py
# plants in a copy of the RTL under build/mutants/, never in rtl/ itself, to show that
# the named test catches it. Rows are only added (dv/mutants/draw.py). A row is taken out
# only if it does not build or its line is gone. state: planned, active (runs in CI),
# waived (the note gives the reason) or equivalent (proved by dv/mutants/prove.py).
"""

SKIPPED = re.compile(
    r"(input|output|inout|wire|reg|integer|genvar|parameter|localparam|module|endmodule|"
    r"function|endfunction|task|endtask|generate|endgenerate|begin|end|else|default|case|"
    r"endcase|always|initial|for)\b|`|//|/\*|\*|\(|\)")
DECLARATION = re.compile(r"(input|output|inout|wire|reg|integer)\b")
CONTROL_NAMES = re.compile(
    r"valid|ready|state|busy|full|empty|count|ptr|credit|grant|req|ack|hold|stall|drop|"
    r"lock|enable|_en\b|err|timeout|pending|start|last|first|flag|sel|flush|mode|commit|"
    r"live|hit|match|accept|reject|block|diode|epoch|tag", re.IGNORECASE)


def outside_brackets(text):
    """Blanks ranges, indexes and a trailing comment, which are never mutated."""
    depth = 0
    result = []
    for index, char in enumerate(text):
        if depth == 0 and text.startswith("//", index):
            return "".join(result).ljust(len(text))
        if char == "[":
            depth += 1
        result.append(char if depth == 0 else " ")
        if char == "]":
            depth -= 1
    return "".join(result)


def swap(old, new):
    def apply(text):
        index = outside_brackets(text).find(old)
        return None if index < 0 else text[:index] + new + text[index + len(old):]
    return apply


def invert_condition(text):
    match = re.search(r"\bif \(", text)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return text[:start] + "(!" + text[start:index + 1] + ")" + text[index + 1:]
    return None


def hold_register(text):
    match = re.search(r"\b(\w+)_reg(\s*<=\s*)\1_next\b", text)
    if not match:
        return None
    return text[:match.start()] + f"{match.group(1)}_reg{match.group(2)}{match.group(1)}_reg" + \
        text[match.end():]


def flip_constant_bit(text):
    masked = outside_brackets(text)
    match = re.search(r"\b(\d+)'([bhd])([0-9a-fA-F_]+)\b", masked)
    if not match:
        return None
    width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
    value = int(digits, {"b": 2, "h": 16, "d": 10}[base]) ^ 1
    if base == "b":
        flipped = format(value, "b").zfill(len(digits))
    elif base == "h":
        flipped = format(value, "X" if digits.isupper() else "x").zfill(len(digits))
    else:
        flipped = str(value)
    return text[:match.start()] + f"{width}'{base}{flipped}" + text[match.end():]


# Fixed operator list: name, class (None: from the assigned name), mutation
OPERATORS = [
    ("eq-to-ne", "control", swap(" == ", " != ")),
    ("ne-to-eq", "control", swap(" != ", " == ")),
    ("and-to-or", "control", swap(" && ", " || ")),
    ("or-to-and", "control", swap(" || ", " && ")),
    ("invert-if", "control", invert_condition),
    ("hold-register", None, hold_register),
    ("plus-to-minus", "data", swap(" + ", " - ")),
    ("minus-to-plus", "data", swap(" - ", " + ")),
    ("flip-bit", None, flip_constant_bit),
    ("bitand-to-bitor", None, swap(" & ", " | ")),
    ("bitor-to-bitand", None, swap(" | ", " & ")),
]


def line_class(text):
    target = re.match(r"\s*(?:assign\s+)?([\w.]+)", text)
    return "control" if target and CONTROL_NAMES.search(target.group(1)) else "data"


def candidate(text):
    stripped = text.strip()
    if not stripped or stripped.startswith(("//", "/*", "*", "`")):
        return False
    if "if (" in stripped or (DECLARATION.match(stripped) and "=" in stripped):
        return True
    return not SKIPPED.match(stripped)


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
        for line in lines[1:]:
            if line.strip():
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def pick_test(tests, source):
    unit = os.path.basename(source)[len("ipn_"):-len(".v")]
    for name in tests:
        if unit in name:
            return name
    return None


def shuffled(entries, seed):
    """shuf with `yes SEED` as its random source, so a draw can be repeated by hand."""
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        line = f"{seed}\n"
        source.write(line * (64 * len(entries) // len(line) + 65536))
    try:
        result = subprocess.run(["shuf", "--random-source=" + source.name],
                                input="\n".join(entries) + "\n", capture_output=True,
                                text=True, check=True)
    finally:
        os.unlink(source.name)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--files", nargs="+", default=["rtl/ipn_*.v"],
                        help="RTL files or patterns to draw from")
    parser.add_argument("--each-file", action="store_true",
                        help="give every file one row before any file gets a second")
    parser.add_argument("--tests", default="dv/tests/tests.list")
    parser.add_argument("--default-test", default="-",
                        help="test for units whose name no test carries")
    parser.add_argument("--table", default=TABLE)
    args = parser.parse_args()

    sources = []
    for pattern in args.files:
        matched = sorted(glob.glob(pattern))
        if not matched:
            sys.exit(f"no files match {pattern}")
        sources += [source for source in matched if source not in sources]
    tests = []
    if os.path.exists(args.tests):
        with open(args.tests) as handle:
            tests = [line.split()[0] for line in handle if line.split() and not line.startswith("#")]

    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows} | {(row["file"], row["old"]) for row in rows}
    texts = {source: open(source).read().splitlines() for source in sources}
    entries = [f"{source}:{number}" for source in sources
               for number, text in enumerate(texts[source], 1)
               if candidate(text) and (source, str(number)) not in taken
               and (source, text.strip()) not in taken]

    quota = {"control": args.count // 2, "data": args.count - args.count // 2}
    used = {name: 0 for name, _, _ in OPERATORS}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    added = []
    draw_order = shuffled(entries, args.seed)

    # With --each-file the shuffled list is walked twice: the first walk takes a line only
    # from a file that has no row yet, the second fills the count.
    walks = [draw_order, draw_order] if args.each_file else [draw_order]
    drawn = set()
    for walk, entry in [(index, entry) for index, walk in enumerate(walks) for entry in walk]:
        if not any(quota.values()):
            break
        source, number = entry.rsplit(":", 1)
        if entry in drawn or (args.each_file and walk == 0
                              and any(row[1] == source for row in added)):
            continue
        text = texts[source][int(number) - 1]
        choices = []
        for order, (name, kind, mutate) in enumerate(OPERATORS):
            mutated = mutate(text)
            kind = kind or line_class(text)
            if mutated and mutated != text and quota[kind] > 0:
                choices.append((used[name], order, name, kind, mutated))
        if not choices:
            continue
        _, _, name, kind, mutated = min(choices)
        used[name] += 1
        quota[kind] -= 1
        drawn.add(entry)
        test = pick_test(tests, source) or args.default_test
        added.append([f"M{next_id:03d}", source, number, text.strip(), mutated.strip(), kind,
                      test, "planned", f"draw seed {args.seed}, {name}"])
        next_id += 1

    new_table = not os.path.exists(args.table)
    with open(args.table, "a") as table:
        if new_table:
            table.write(HEADER + "\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added to {args.table} from {len(entries)} candidate lines")
    missing = [source for source in sources if not any(row[1] == source for row in added)]
    if args.each_file and missing:
        print("warning: no row drawn in " + " ".join(missing))
    if any(quota.values()):
        print(f"warning: short of the count by {quota['control']} control and {quota['data']} data rows")


if __name__ == "__main__":
    main()
