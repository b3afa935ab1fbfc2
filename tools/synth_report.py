#!/usr/bin/env python3
"""Summary of a gatesyn run of tools/synth.tcl: cell count, worst slack, worst path per unit."""

import re
import sys


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: synth_report.py SYNTH_LOG")
    lines = open(sys.argv[1]).read().splitlines()

    figures = {}
    units = []
    section = None
    for line in lines:
        if line.startswith("ERROR"):
            sys.exit("synth_report.py: the log holds an error: " + line)
        marker = re.match(r"@@ (\S+)\s*(.*)", line)
        if marker:
            key, value = marker.groups()
            if key in ("cells", "worst_slack", "tns"):
                figures[key] = value
            elif key == "unit":
                section = value
                units.append([value, None, None, None])
            else:
                section = None
            continue
        if units and section == units[-1][0]:
            endpoint = re.match(r"Endpoint (\S+), slack (\S+)", line)
            start = re.match(r"Startpoint (\S+?),? ", line)
            if endpoint and units[-1][1] is None:
                units[-1][1], units[-1][2] = endpoint.groups()
            elif start and units[-1][3] is None:
                units[-1][3] = start.group(1)

    for key in ("cells", "worst_slack"):
        if key not in figures:
            sys.exit(f"synth_report.py: no {key} figure in the log, so synthesis did not finish")

    print(f"cells               {figures['cells']}")
    print(f"worst setup slack   {float(figures['worst_slack']):.1f} ps")
    print(f"total neg. slack    {float(figures.get('tns', 0)):.1f} ps")
    print()
    print(f"{'unit':26} {'slack ps':>10}  startpoint -> endpoint")
    for unit, endpoint, slack, start in units:
        if endpoint is None:
            print(f"{unit:26} {'-':>10}  no timed path")
        else:
            print(f"{unit:26} {float(slack):10.1f}  {start} -> {endpoint}")


if __name__ == "__main__":
    main()
