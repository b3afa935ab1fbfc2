#!/usr/bin/env python3
"""Writes the equivalence checker's job for the routed netlist against the RTL reference."""

import argparse
import sys

# Findings that leave values of the reference open; an x of the reference may then take
# any value that the netlist chose
OPEN_VALUES = ("x", "undriven", "full_case", "parallel_case")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--findings", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--wall", type=int, default=3600)
    args = parser.parse_args()

    kinds = set()
    for line in open(args.findings):
        words = line.split()
        if words and not line.startswith("#"):
            kinds.add(words[0])
    if "stop" in kinds:
        sys.exit("eqcheck_job.py: the reference was not written (a stop finding)")
    open_values = sorted(kinds & set(OPEN_VALUES))
    libs = ", ".join(f"'{lib}'" for lib in args.libs.split())

    print("input_paths:")
    print("  - ['in/ref.v', 'in/ref.v.boxes']")
    print("  - ['in/routed.v', 'in/ref.v.boxes']")
    print(f"verilog_design1_top: '{args.top}'")
    print(f"verilog_design2_top: '{args.top}'")
    print(f"liberty_files: [{libs}]")
    print("mode: replace")
    print(f"golden_x: {'dont_care' if open_values else 'free'}")
    print("coarse_cells: true")
    print("clock: ['clk']")
    print("hints: ['in/stages']")
    print("report_json: 'report.json'")
    print(f"budget_wall_s: {args.wall}")
    if open_values:
        print(f"# the reference leaves values open: {', '.join(open_values)}")


if __name__ == "__main__":
    main()
