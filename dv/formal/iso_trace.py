#!/usr/bin/env python3
"""Show where the two copies of an isolation trace part.

Reads a trace of the isolation harness and prints, for every step from the first live
step on, the receiver inputs that differ between the copies and the sender outputs that
differ, field by field.
"""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HARNESS = ROOT / "dv" / "formal" / "ipn_iso_harness.sv"
DEFINES = ROOT / "rtl" / "ipn_defs.vh"


def read_defines():
    values = {}
    for line in DEFINES.read_text().splitlines():
        match = re.match(r"`define\s+(\w+)\s+(\d+)\s*$", line)
        if match:
            values[match.group(1)] = int(match.group(2))
    return values


def width_of(text, defines):
    """Width of a field declared as logic [A-1:0], logic or a struct type."""
    match = re.search(r"\[(.+):0\]", text)
    if not match:
        return 1
    expr = match.group(1)
    expr = re.sub(r"`(\w+)", lambda m: str(defines[m.group(1)]), expr)
    return eval(expr, {"__builtins__": {}}) + 1


def read_structs(defines):
    """Fields of the harness structs, most significant first, as (name, type, width)."""
    text = HARNESS.read_text()
    structs = {}
    for body, name in re.findall(r"typedef struct packed \{(.*?)\}\s*(\w+);", text, re.S):
        fields = []
        for line in body.strip().splitlines():
            line = line.strip().rstrip(";")
            words = line.split()
            fields.append((words[-1], words[0], line))
        structs[name] = fields
    return structs


def layout(structs, defines, type_name, prefix=""):
    """Flat list of (name, msb, lsb) for a struct, with bit 0 at the end of the list."""
    entries = []
    for name, kind, line in structs[type_name]:
        if kind in structs:
            entries.extend(layout(structs, defines, kind, f"{prefix}{name}."))
        else:
            entries.append((f"{prefix}{name}", width_of(line, defines)))
    return entries


def slices(entries):
    total = sum(width for _, width in entries)
    result = []
    msb = total - 1
    for name, width in entries:
        result.append((name, msb, msb - width + 1))
        msb -= width
    return result, total


def read_vcd(path, wanted):
    """Values of the wanted top-level signals at each step, one step per clock period."""
    codes = {}
    scope = []
    values = {}
    frames = []
    with open(path) as vcd:
        for line in vcd:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scope.append(words[2])
            elif words[0] == "$upscope":
                scope.pop()
            elif words[0] == "$var" and len(scope) == 1 and words[4] in wanted:
                codes.setdefault(words[3], []).append(words[4])
            elif words[0] == "$enddefinitions":
                break
        time = None
        for line in vcd:
            line = line.strip()
            if not line:
                continue
            if line[0] == "#":
                if time is not None:
                    frames.append((time, dict(values)))
                time = int(line[1:])
            elif line[0] == "b":
                value, code = line[1:].split()
                for name in codes.get(code, []):
                    values[name] = value
            elif line[0] in "01xz":
                for name in codes.get(line[1:], []):
                    values[name] = line[0]
    if time is not None:
        frames.append((time, dict(values)))
    # A step starts with the rising edge of the clock
    return [frame for _, frame in frames if frame.get("clk") == "1"]


def field(value, msb, lsb, total):
    bits = value.rjust(total, "0")
    return bits[total - 1 - msb:total - lsb]


def show(bits):
    if len(bits) <= 16:
        return f"{int(bits, 2):#x}" if set(bits) <= {"0", "1"} else bits
    return f"{len(bits)} bits"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace", help="trace.vcd of a failed isolation run")
    parser.add_argument("--steps", type=int, default=0, help="steps to show after the live one")
    args = parser.parse_args()

    defines = read_defines()
    structs = read_structs(defines)
    port_in, in_total = slices(layout(structs, defines, "port_in_t"))
    port_out, out_total = slices(layout(structs, defines, "port_out_t"))
    wanted = {"mode_live_a", "y_a", "y_b", "x_out_a", "x_out_b", "clk"}
    cycles = read_vcd(args.trace, wanted)
    live = next((n for n, s in enumerate(cycles) if s.get("mode_live_a") == "1"), None)
    if live is None:
        print("the one-way mode is never live in this trace")
        return 1
    print(f"mode live from step {live}, trace ends at step {len(cycles) - 1}")
    last = len(cycles) if not args.steps else min(len(cycles), live + args.steps + 1)
    for step in range(live, last):
        sample = cycles[step]
        notes = []
        for name, msb, lsb in port_in:
            a = field(sample.get("y_a", "0"), msb, lsb, in_total)
            b = field(sample.get("y_b", "0"), msb, lsb, in_total)
            if a != b:
                notes.append(f"  Y input {name}: A {show(a)}, B {show(b)}")
        for name, msb, lsb in port_out:
            a = field(sample.get("x_out_a", "0"), msb, lsb, out_total)
            b = field(sample.get("x_out_b", "0"), msb, lsb, out_total)
            if a != b:
                notes.append(f"  X OUTPUT {name}: A {show(a)}, B {show(b)}")
        if notes:
            print(f"step {step}")
            print("\n".join(notes))
    return 0


if __name__ == "__main__":
    sys.exit(main())
