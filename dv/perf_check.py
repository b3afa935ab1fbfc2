#!/usr/bin/env python3
"""Compares the figures a performance test printed with the requirements' targets."""

import re
import sys

# Targets of the requirements: payload per direction, header latency with idle egress, and
# cycles from a commit's last affected read draining to its flip. Reads have no target.
THROUGHPUT_TARGET_GBPS = 14.4
LATENCY_TARGET_CYCLES = 32
RECONFIG_TARGET_CYCLES = 2000
RECONFIG_COMMITS = 500
KINDS = ("throughput", "throughput_lut", "latency", "reconfig", "read")


def figures(log_path, name):
    pattern = re.compile(r"^PERF " + name + r" (.*)$")
    with open(log_path, errors="replace") as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if match:
                return dict(word.split("=", 1) for word in match.group(1).split())
    sys.exit(f"{log_path}: no 'PERF {name}' line")


def main():
    if len(sys.argv) != 3 or sys.argv[2] not in KINDS:
        sys.exit("usage: perf_check.py LOG " + "|".join(KINDS))
    log_path, kind = sys.argv[1], sys.argv[2]
    if kind in ("throughput", "throughput_lut"):
        window = "lookup-table window" if kind == "throughput_lut" else "direct window"
        values = figures(log_path, "throughput_gbps")
        rows = [(key, float(values[key])) for key in ("host_to_secure", "secure_to_host")]
        met = all(value >= THROUGHPUT_TARGET_GBPS for _, value in rows)
        for key, value in rows:
            print(f"throughput {key} through the {window}: {value:.2f} GB/s "
                  f"(target at least {THROUGHPUT_TARGET_GBPS})")
    elif kind == "latency":
        values = figures(log_path, "latency_cycles")
        value = int(values["max"])
        met = value <= LATENCY_TARGET_CYCLES
        print(f"latency: {value} cycles (target at most {LATENCY_TARGET_CYCLES})")
    elif kind == "reconfig":
        values = figures(log_path, "reconfig")
        commits = int(values["commits"])
        live = int(values["live_seen"])
        worst = int(values["worst_cycles_after_drain"])
        met = commits >= RECONFIG_COMMITS and live >= commits and worst <= RECONFIG_TARGET_CYCLES
        print(f"reconfig: {live} of {commits} commits went live, worst {worst} cycles after the "
              f"last affected read drained (target at most {RECONFIG_TARGET_CYCLES} over "
              f"{RECONFIG_COMMITS} commits)")
    else:
        values = figures(log_path, "read_throughput_gbps")
        for key in ("host_reads", "secure_reads"):
            print(f"read throughput {key}: {float(values[key]):.2f} GB/s with "
                  f"{values['outstanding']} reads outstanding (no target)")
        met = True
    print("target met" if met else "target missed")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
