#!/usr/bin/env python3
"""Lines of logic per RTL module, against the guide of about 600."""

import argparse
import re
import sys

DECLARATION = re.compile(r"^(wire|reg|localparam|parameter|genvar|integer)\b")
CONNECTION = re.compile(r"^\.\w+\s*\(")
INSTANCE = re.compile(r"^ipn_\w+\s*(#\s*\(|u_\w+\s*\()")


def count(path):
    """Returns the module name and its lines of logic: lines outside comments and the port
    list that are neither declarations nor an instance's header or port connections."""
    text = open(path).read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    lines = [line.split("//")[0].strip() for line in text.splitlines()]
    lines = [line for line in lines if line]
    name = None
    in_ports = False
    logic = 0
    for line in lines:
        found = re.match(r"^module\s+(\w+)", line)
        if found:
            if name:
                raise ValueError(f"{path}: more than one module")
            name = found.group(1)
            in_ports = True
            continue
        if in_ports:
            in_ports = not line.endswith(");")
            continue
        if line in ("endmodule", ");", ")", "end", "endgenerate", "generate"):
            continue
        if DECLARATION.match(line) or CONNECTION.match(line) or INSTANCE.match(line):
            continue
        if line.startswith(("`include", "`define", "`ifdef", "`ifndef", "`else", "`endif")):
            continue
        logic += 1
    if name is None or in_ports:
        raise ValueError(f"{path}: no module with a closed port list")
    return name, logic


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--limit", type=int, default=600)
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    rows = []
    for path in args.files:
        try:
            rows.append(count(path))
        except (OSError, ValueError) as error:
            print(f"error: {error}", file=sys.stderr)
            return 1
    over = [(name, logic) for name, logic in rows if logic > args.limit]
    for name, logic in sorted(rows, key=lambda row: -row[1])[:5]:
        print(f"{name:24s} {logic:5d}")
    for name, logic in over:
        print(f"error: {name} has {logic} lines of logic, past {args.limit}", file=sys.stderr)
    print(f"{len(rows)} modules, {len(over)} past {args.limit} lines of logic")
    return 1 if over else 0


if __name__ == "__main__":
    sys.exit(main())
