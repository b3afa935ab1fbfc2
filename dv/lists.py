"""Test lists, known failures, Verilog file lists and results tables."""

import os
import sys


class ListError(Exception):
    pass


def read_rows(path):
    """Words of each line, without comments and blank lines, with the line number."""
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if line:
                yield number, line.split()


def parse_tests(path, default_timeout):
    tests = {}
    for number, words in read_rows(path):
        if len(words) < 5:
            sys.exit(f"{path}:{number}: expected NAME FILELIST TOP CSOURCES SEED [PLUSARGS...]")
        name, filelist, top, csources, seed = words[:5]
        if name in tests:
            sys.exit(f"{path}:{number}: test {name} is listed twice")
        test = {
            "name": name,
            "filelist": filelist,
            "top": top,
            "csources": [] if csources == "-" else csources.split(","),
            "seed": seed,
            "dut": None,
            "timeout": default_timeout,
            "plusargs": [],
        }
        for word in words[5:]:
            if word.startswith("+dut="):
                test["dut"] = word[len("+dut="):]
            elif word.startswith("timeout="):
                test["timeout"] = float(word[len("timeout="):])
            else:
                test["plusargs"].append(word)
        tests[name] = test
    return tests


def parse_known(path, simulator):
    """Known failures; a row whose second word is simulator=NAME holds for that one alone."""
    known = {}
    if path and os.path.exists(path):
        for _, words in read_rows(path):
            name, rest = words[0], words[1:]
            if rest and rest[0].startswith("simulator="):
                if rest[0][len("simulator="):] != simulator:
                    continue
                rest = rest[1:]
            known[name] = " ".join(rest) or "no reason given"
    return known


def read_filelist(path, root=".", seen=None):
    """Source files of a Verilog file list, following nested -f lists. Paths count from root."""
    seen = seen if seen is not None else []
    full = os.path.join(root, path)
    if not os.path.isfile(full):
        raise ListError(f"{path}: file list is missing")
    for number, raw in enumerate(open(full), 1):
        line = raw.split("//", 1)[0].split("#", 1)[0].strip()
        if not line or line.startswith("+"):
            continue
        if line.startswith("-f "):
            read_filelist(line[3:].strip(), root, seen)
        elif line.endswith((".v", ".sv")):
            seen.append(os.path.normpath(line))
        else:
            raise ListError(f"{path}:{number}: cannot read '{line}'")
    return seen


def write_table(path, header, rows):
    """A tab-separated table with a header line."""
    with open(path, "w") as table:
        table.write("\t".join(header) + "\n")
        for row in rows:
            table.write("\t".join(str(value) for value in row) + "\n")


def read_table(path):
    """Rows of a table that write_table wrote, as dictionaries keyed by the header."""
    if not os.path.isfile(path):
        raise ListError(f"{path}: results table is missing")
    lines = open(path).read().splitlines()
    if not lines:
        raise ListError(f"{path}: results table is empty")
    header = lines[0].split("\t")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        values = line.split("\t")
        if len(values) != len(header):
            raise ListError(f"{path}:{number}: expected {len(header)} columns")
        rows.append(dict(zip(header, values)))
    return rows
