#!/usr/bin/env python3
"""Compare the traces of the isolation runs, each against the reference variant of its bench and side."""

import argparse
import itertools
import os
import sys

# Cycles each bench must compare after its divergence, by reference variant
MIN_CYCLES_AFTER_DIVERGENCE = {0: 20000, 8: 7000}


class TraceError(Exception):
    pass


def read_header(path):
    """The header lines, and the divergence and end that a run may write once it knows them."""
    header = {}
    with open(path) as trace:
        for line in trace:
            if not line.startswith("#"):
                continue
            words = line[1:].split()
            if len(words) >= 2 and words[0] != "end":
                header[words[0]] = words[1:]
    for key in ("x", "variant", "reference", "t_div", "t_end", "fields"):
        if key not in header:
            raise TraceError(f"{path}: no '{key}' line in the header")
    return {
        "x": header["x"][0],
        "variant": int(header["variant"][0]),
        "reference": int(header["reference"][0]),
        "t_div": int(header["t_div"][0]),
        "t_end": int(header["t_end"][0]),
        "fields": header["fields"],
    }


def cycles(path, fields, t_end):
    """Yields (cycle, values) for every cycle, and checks that none is missing."""
    expected = 0
    ended = None
    with open(path) as trace:
        for number, line in enumerate(trace, 1):
            if line.startswith("# end"):
                ended = int(line.split()[2])
                continue
            if line.startswith("#"):
                continue
            if ended is not None:
                raise TraceError(f"{path}:{number}: data after the end line")
            words = line.split()
            if len(words) != len(fields):
                raise TraceError(f"{path}:{number}: {len(words)} values, expected {len(fields)}")
            cycle = int(words[0])
            if cycle != expected:
                raise TraceError(f"{path}:{number}: cycle {cycle}, expected {expected}")
            expected += 1
            yield cycle, words[1:]
    if ended is None or ended != expected - 1 or ended != t_end:
        raise TraceError(f"{path}: cut short after cycle {expected - 1}, expected cycles up to {t_end}")


def check_run(directory, name):
    """The run's own result: exit status, verdict line, and a complete trace header."""
    problems = []
    status_path = os.path.join(directory, name + ".rc")
    log_path = os.path.join(directory, name + ".log")
    trace_path = os.path.join(directory, name + ".trace")
    if not os.path.exists(status_path):
        problems.append("no exit status (the run did not finish)")
    elif open(status_path).read().strip() != "0":
        problems.append(f"exit status {open(status_path).read().strip()}")
    if not os.path.exists(log_path):
        problems.append("no log")
    else:
        lines = open(log_path, errors="replace").read().splitlines()
        if "TEST PASSED" not in lines:
            problems.append("no TEST PASSED line in the log")
    header = None
    if not os.path.exists(trace_path):
        problems.append("no trace")
    else:
        try:
            header = read_header(trace_path)
            minimum = MIN_CYCLES_AFTER_DIVERGENCE.get(header["reference"])
            if minimum is None:
                problems.append(f"no bench has reference variant {header['reference']}")
            elif header["t_end"] - header["t_div"] < minimum:
                problems.append(f"trace ends {header['t_end'] - header['t_div']} cycles "
                                f"after the divergence, fewer than {minimum}")
        except TraceError as error:
            problems.append(str(error))
            header = None
    return trace_path, header, problems


def show(value):
    return value if len(value) <= 40 else value[:16] + "..." + value[-16:]


def compare(reference_path, reference, run_path, run):
    """Returns a list of problems, the first differing cycle and the cycles compared."""
    fields = reference["fields"]
    if run["fields"] != fields or run["t_div"] != reference["t_div"] \
            or run["t_end"] != reference["t_end"] or run["x"] != reference["x"] \
            or run["reference"] != reference["reference"]:
        return [f"header differs from {os.path.basename(reference_path)}"], None, 0
    t_div = reference["t_div"]
    problems = []
    first = None
    first_by_field = {}
    differing = 0
    compared = 0
    pairs = itertools.zip_longest(cycles(reference_path, fields, reference["t_end"]),
                                  cycles(run_path, fields, run["t_end"]))
    for ours, theirs in pairs:
        if ours is None or theirs is None:
            raise TraceError("traces of different lengths")
        cycle, left = ours
        right = theirs[1]
        if cycle >= t_div:
            compared += 1
        if left == right:
            continue
        changed = [i for i in range(len(left)) if left[i] != right[i]]
        if cycle < t_div:
            problems.append(f"differs at cycle {cycle}, before the divergence cycle {t_div}: "
                            "the runs are not identical where they should be")
            return problems, cycle, compared
        differing += 1
        for i in changed:
            first_by_field.setdefault(fields[i + 1], cycle)
        if first is None:
            first = cycle
            lines = [f"first difference at cycle {cycle} ({cycle - t_div} after the divergence):"]
            for i in changed:
                lines.append(f"    {fields[i + 1]}: {show(left[i])} (variant {reference['variant']})"
                             f" vs {show(right[i])} (variant {run['variant']})")
            problems.append("\n".join(lines))
    if first is not None:
        order = sorted(first_by_field.items(), key=lambda item: item[1])
        problems.append(f"{differing} cycles differ; first cycle per signal: "
                        + ", ".join(f"{field} {cycle}" for field, cycle in order))
    return problems, first, compared


def group_of(name):
    """Side and reference variant of a run named SIDE_VARIANT."""
    side, variant = name.rsplit("_", 1)
    return side, max(r for r in MIN_CYCLES_AFTER_DIVERGENCE if r <= int(variant))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="folder of the runs' traces, logs and exit status")
    parser.add_argument("runs", nargs="+", help="run names SIDE_VARIANT; variants 0 and 8 are the references")
    args = parser.parse_args()

    failed = False
    headers = {}
    for name in args.runs:
        path, header, problems = check_run(args.dir, name)
        if problems:
            failed = True
            for problem in problems:
                print(f"{name}: {problem}")
        if header is not None:
            headers[name] = (path, header)

    groups = sorted({group_of(name) for name in args.runs})
    total_cycles = 0
    total_pairs = 0
    for side, reference_variant in groups:
        names = [name for name in args.runs if group_of(name) == (side, reference_variant)]
        reference_name = f"{side}_{reference_variant}"
        if reference_name not in names:
            print(f"{side}: no reference run {reference_name}")
            failed = True
            continue
        if reference_name not in headers:
            print(f"{side}: reference run {reference_name} has no usable trace")
            failed = True
            continue
        reference_path, reference = headers[reference_name]
        for name in names:
            if name == reference_name:
                continue
            if name not in headers:
                print(f"{side}: {name} against {reference_name}: no usable trace")
                failed = True
                continue
            run_path, run = headers[name]
            try:
                problems, first, compared = compare(reference_path, reference, run_path, run)
            except TraceError as error:
                problems, first, compared = [str(error)], None, 0
            total_cycles += compared
            total_pairs += 1
            if problems:
                failed = True
                print(f"{side}: {name} against {reference_name}: FAIL")
                for problem in problems:
                    print("  " + problem)
            else:
                print(f"{side}: {name} against {reference_name}: {compared} cycles equal "
                      f"from cycle {reference['t_div']} to {reference['t_end']}")

    print(f"isolation: {len(args.runs)} runs, {total_pairs} comparisons, {total_cycles} cycles compared")
    if failed:
        print("isolation: FAILED")
        return 1
    print("isolation: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
