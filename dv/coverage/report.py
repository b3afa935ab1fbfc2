#!/usr/bin/env python3
"""Merges Verilator coverage files and reports RTL line and branch coverage and cover points."""

import argparse
import collections
import glob
import os
import re
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import lists  # noqa: E402

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
BRANCH_ARMS = ("if", "else", "elsif", "cond_then", "cond_else")
COVER = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)


class Failure(Exception):
    pass


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, totals, per_test):
    """Adds one coverage file's counts; points are keyed without their instance."""
    text = open(path, errors="replace").read().splitlines()
    if not text or text[0].strip() != HEADER:
        raise Failure(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(text[1:], 2):
        if not line.strip() or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        for name in ("f", "l", "t", "o"):
            if name not in fields:
                raise Failure(f"{path}:{number}: point without '{name}'")
        key = (os.path.normpath(fields["f"]), int(fields["l"]), fields.get("n", ""),
               fields["t"], fields["o"], fields.get("S", fields["l"]))
        count = int(match.group(2))
        totals[key] += count
        if count and fields["t"] == "user":
            per_test[fields["o"]].add(os.path.basename(os.path.dirname(path)))


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(open(path), 1):
        line = raw.split("#", 1)[0].rstrip()
        if not line.strip():
            continue
        words = [word.strip() for word in line.split("|")]
        if len(words) != 4 or not all(words):
            raise Failure(f"{path}:{number}: expected FILE | line or branch | TEXT | REASON")
        file, kind, text, reason = words
        if kind not in ("line", "branch"):
            raise Failure(f"{path}:{number}: kind must be line or branch")
        rules.append({"where": f"{path}:{number}", "file": os.path.normpath(file),
                      "kind": kind, "text": text, "reason": reason, "used": 0})
    return rules


def source_lines(path, cache={}):
    if path not in cache:
        cache[path] = open(path, errors="replace").read().splitlines()
    return cache[path]


def excluded(rules, kind, file, line):
    text = source_lines(file)[line - 1] if line <= len(source_lines(file)) else ""
    for rule in rules:
        if rule["kind"] == kind and rule["file"] == file and rule["text"] in text:
            rule["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", required=True,
                        help="folder whose subfolders hold one coverage.dat per test")
    parser.add_argument("--filelist", default="rtl/ipn.f", help="RTL files that are counted")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--covers", default="dv/coverage/coverage.f",
                        help="file list of the bound cover modules")
    parser.add_argument("--minimum", type=float, default=90.0,
                        help="least total line and branch percentage")
    parser.add_argument("--results",
                        help="the runner's results table; each test that passed must have "
                        "its coverage.dat")
    parser.add_argument("--uncovered", help="write the uncovered lines and branches here")
    args = parser.parse_args()

    rtl = lists.read_filelist(args.filelist)
    if not rtl:
        raise Failure(f"{args.filelist}: no RTL files")
    cover_files = lists.read_filelist(args.covers)
    if not os.path.isfile(args.exclusions):
        raise Failure(f"{args.exclusions}: exclusion list is missing")
    rules = read_exclusions(args.exclusions)

    paths = sorted(glob.glob(os.path.join(args.tests, "*", "coverage.dat")))
    if not paths:
        raise Failure(f"{args.tests}: no coverage files")
    present = {os.path.basename(os.path.dirname(path)) for path in paths}
    expected = [row["test"] for row in lists.read_table(args.results)
                if row["status"] == "pass"] if args.results else []
    missing = [name for name in expected if name not in present]
    if missing:
        raise Failure("no coverage file from " + " ".join(missing))
    totals = collections.Counter()
    per_test = collections.defaultdict(set)
    for path in paths:
        read_points(path, totals, per_test)

    # Lines: every source line of a block or arm point, hit when a point over it ran.
    # Branches: every if, else and ternary arm point.
    line_counts = collections.defaultdict(dict)
    branch_points = collections.defaultdict(list)
    for (file, line, column, kind, arm, span), count in totals.items():
        if file not in rtl or kind not in ("line", "branch"):
            continue
        if arm in BRANCH_ARMS or arm.startswith("case"):
            branch_points[file].append((line, column, arm, count))
        if not arm.startswith("cond_"):
            for number in parse_ranges(span):
                line_counts[file][number] = max(line_counts[file].get(number, 0), count)

    rows = []
    uncovered = []
    total = {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0,
             "lines_excluded": 0, "branches_excluded": 0}
    for file in rtl:
        # Verilator puts points on procedural code only, so a file of continuous assignments
        # and instances has none
        if not os.path.isfile(file):
            raise Failure(f"{file}: listed in {args.filelist} but missing")
        row = {"file": file, "lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0,
               "lines_excluded": 0, "branches_excluded": 0}
        for number, count in sorted(line_counts[file].items()):
            if excluded(rules, "line", file, number):
                row["lines_excluded"] += 1
                continue
            row["lines"] += 1
            row["lines_hit"] += count > 0
            if not count:
                uncovered.append(f"{file}:{number}: line")
        for line, column, arm, count in sorted(branch_points[file]):
            if excluded(rules, "branch", file, line):
                row["branches_excluded"] += 1
                continue
            row["branches"] += 1
            row["branches_hit"] += count > 0
            if not count:
                uncovered.append(f"{file}:{line}: branch {arm} (column {column})")
        for name in total:
            total[name] += row[name]
        rows.append(row)

    errors = []
    for rule in rules:
        if not rule["used"]:
            errors.append(f"{rule['where']}: exclusion matches nothing in {rule['file']}")

    print(f"{len(paths)} coverage files from {args.tests}")
    print()
    print(f"{'RTL file':32} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for row in rows + [dict(total, file="total")]:
        lines = f"{row['lines_hit']}/{row['lines']}"
        branches = f"{row['branches_hit']}/{row['branches']}"
        if not row["lines"] and not row["branches"]:
            print(f"{row['file']:32} {'no procedural code':>44}")
            continue
        print(f"{row['file']:32} {lines:>15} {percent(row['lines_hit'], row['lines']):6.1f} "
              f"{branches:>15} {percent(row['branches_hit'], row['branches']):6.1f}")
    print(f"excluded: {total['lines_excluded']} lines and {total['branches_excluded']} branches "
          f"by {len(rules)} rules of {args.exclusions}")

    # Cover points of the bound cover modules, each of which must be hit
    names = []
    for path in cover_files:
        names += COVER.findall(open(path).read())
    if not names:
        errors.append(f"{args.covers}: no cover properties")
    if len(set(names)) != len(names):
        errors.append("cover point names are not unique")
    counts = collections.Counter()
    seen = set()
    for (file, line, column, kind, arm, span), count in totals.items():
        if kind == "user" and file in cover_files:
            counts[arm] += count
            seen.add(arm)
    print()
    print(f"{'cover point':40} {'count':>10}  tests")
    hit = 0
    for name in names:
        tests = sorted(per_test.get(name, ()))
        shown = " ".join(tests[:3]) + (f" and {len(tests) - 3} more" if len(tests) > 3 else "")
        if name not in seen:
            print(f"{name:40} {'absent':>10}")
            errors.append(f"cover point {name} is not in the coverage database")
        else:
            print(f"{name:40} {counts[name]:>10}  {shown}")
            if counts[name]:
                hit += 1
            else:
                errors.append(f"cover point {name} was not hit")
    print(f"cover points hit: {hit} of {len(names)}")

    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            handle.write("\n".join(uncovered) + ("\n" if uncovered else ""))

    line_total = percent(total["lines_hit"], total["lines"])
    branch_total = percent(total["branches_hit"], total["branches"])
    if line_total < args.minimum:
        errors.append(f"line coverage {line_total:.1f}% is under {args.minimum:.0f}%")
    if branch_total < args.minimum:
        errors.append(f"branch coverage {branch_total:.1f}% is under {args.minimum:.0f}%")
    print()
    for error in errors:
        print("error: " + error)
    print(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
          f"cover points {hit} of {len(names)}: {'FAIL' if errors else 'PASS'}")
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, lists.ListError, OSError, ValueError) as error:
        print(f"error: {error}")
        print("coverage: FAIL")
        sys.exit(1)
