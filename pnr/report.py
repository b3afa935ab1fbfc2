#!/usr/bin/env python3
"""Sign-off summary of a layout: reads the log of pnr/signoff.tcl and the reports of the router and the rule check."""

import os
import re
import sys

CORNERS = ("WC", "BC")
NUMBERS = ["cells", "physical_cells", "unrouted_nets", "undriven_inputs", "unloaded_outputs"]
for corner in CORNERS:
    NUMBERS += [f"setup_wns_{corner}", f"setup_tns_{corner}", f"hold_wns_{corner}",
                f"hold_tns_{corner}", f"tree_early_{corner}", f"tree_late_{corner}",
                f"port_clock_early_{corner}", f"port_clock_late_{corner}"]

# The uncertainty of the port clock in syn/ipn_top.sdc, which stands for the partners'
# registers anywhere on the tree
PORT_CLOCK_UNCERTAINTY = 50.0


def read_signoff(path):
    figures = {}
    area = None
    for line in open(path).read().splitlines():
        marker = re.match(r"@@ (\S+)\s*(.*)$", line)
        if marker:
            key, value = marker.groups()
            if key in ("section", "done"):
                figures.setdefault(key, []).append(value)
                continue
            if key == "parasitics":
                if value != "extracted":
                    sys.exit(f"report.py: unknown parasitics '{value}' in {path}")
                figures[key] = value
                continue
            if key not in NUMBERS:
                sys.exit(f"report.py: unknown figure '{key}' in {path}")
            try:
                figures[key] = float(value)
            except ValueError:
                sys.exit(f"report.py: figure {key} is not a number: '{value}'")
            continue
        design_area = re.match(r"Design area (\S+) um\^2 (\S+)% utilization", line)
        if design_area:
            area = (float(design_area.group(1)), float(design_area.group(2)))
    missing = [key for key in NUMBERS if key not in figures]
    if missing:
        sys.exit(f"report.py: {path} lacks {', '.join(missing)}")
    if "done" not in figures:
        sys.exit(f"report.py: {path} does not end, so the sign-off script stopped early")
    if "parasitics" not in figures:
        sys.exit(f"report.py: {path} does not say which parasitics it timed with")
    if area is None:
        sys.exit(f"report.py: {path} has no design area line")
    figures["area"], figures["utilization"] = area
    return figures


def count_drc(path):
    if not os.path.exists(path):
        sys.exit(f"report.py: the DRC report {path} is missing")
    count = 0
    for line in open(path):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith((" ", "\t")):
            sys.exit(f"report.py: unparsed line in {path}: {line.rstrip()}")
    return count


def leaf_distance(figures, corner):
    """How far the earliest and the latest leaf of the tree lie from the port clock's arrival"""
    return max(figures[f"tree_late_{corner}"] - figures[f"port_clock_late_{corner}"],
               figures[f"port_clock_early_{corner}"] - figures[f"tree_early_{corner}"])


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: report.py SIGNOFF_LOG REPORTS_DIR")
    figures = read_signoff(sys.argv[1])
    drc = count_drc(os.path.join(sys.argv[2], "5_route_drc.rpt"))
    signoff_drc = count_drc(os.path.join(sys.argv[2], "6_signoff_drc.rpt"))

    rows = [("Parasitics", figures["parasitics"]),
            ("Standard cells (without fill and taps)", f"{figures['cells']:,.0f}"),
            ("Design area", f"{figures['area']:,.0f} um^2"),
            ("Utilization", f"{figures['utilization']:.1f}%"),
            ("Unrouted nets", f"{figures['unrouted_nets']:.0f}"),
            ("Inputs without a driving cell", f"{figures['undriven_inputs']:.0f}"),
            ("Outputs without a load", f"{figures['unloaded_outputs']:.0f}"),
            ("Router DRC violations", f"{drc}"),
            ("Rule check of the final layout", f"{signoff_drc} violations")]
    for corner in CORNERS:
        rows += [(f"Worst setup slack, {corner}", f"{figures[f'setup_wns_{corner}']:+.1f} ps"),
                 (f"Total negative setup slack, {corner}", f"{figures[f'setup_tns_{corner}']:.1f} ps"),
                 (f"Worst hold slack, {corner}", f"{figures[f'hold_wns_{corner}']:+.1f} ps"),
                 (f"Total negative hold slack, {corner}", f"{figures[f'hold_tns_{corner}']:.1f} ps"),
                 (f"Clock tree latency, {corner}",
                  f"{figures[f'tree_early_{corner}']:.1f} to {figures[f'tree_late_{corner}']:.1f} ps"),
                 (f"Port clock arrival, {corner}",
                  f"{figures[f'port_clock_early_{corner}']:.1f} to "
                  f"{figures[f'port_clock_late_{corner}']:.1f} ps"),
                 (f"Farthest tree leaf from the port clock, {corner}",
                  f"{leaf_distance(figures, corner):.1f} ps")]
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")

    failures = []
    if figures["unrouted_nets"] > 0:
        failures.append("unrouted nets")
    if figures["undriven_inputs"] > 0 or figures["unloaded_outputs"] > 0:
        failures.append("ports without a driving cell or a load")
    if drc > 0:
        failures.append("router DRC violations")
    if signoff_drc > 0:
        failures.append("violations in the rule check of the final layout")
    for corner in CORNERS:
        if figures[f"setup_wns_{corner}"] < 0:
            failures.append(f"negative setup slack at {corner}")
        if figures[f"hold_wns_{corner}"] < 0:
            failures.append(f"negative hold slack at {corner}")
        if leaf_distance(figures, corner) > PORT_CLOCK_UNCERTAINTY:
            failures.append(f"a clock tree leaf beyond the port clock's {PORT_CLOCK_UNCERTAINTY:.0f} ps "
                            f"at {corner}")
    if failures:
        print("FAIL: " + ", ".join(failures))
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
