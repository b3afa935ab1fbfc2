#!/usr/bin/env python3
"""Proves mutants of the table equivalent to the unchanged RTL with eqy, one .eqy file a row."""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import time

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import TABLE, read_table  # noqa: E402
from run import plant  # noqa: E402

PROOFS = "dv/mutants/eqy"
WORK = "build/mutants/eqy"


def prepare(folder, row):
    """Gold and gate copies of rtl/, the gate with the row's fault. Returns a problem or None."""
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for side in ("gold", "gate"):
        shutil.copytree("rtl", os.path.join(folder, side, "rtl"))
    os.symlink(os.path.abspath("dv/macros"), os.path.join(folder, "macros"))
    problem = plant(os.path.join(folder, "gate"), row)
    if problem:
        return problem

    # The proof means nothing unless the two copies differ in exactly the row's line.
    gold = open(os.path.join(folder, "gold", row["file"])).read().split("\n")
    gate = open(os.path.join(folder, "gate", row["file"])).read().split("\n")
    changed = [(a, b) for a, b in zip(gold, gate) if a != b]
    if len(gold) != len(gate) or len(changed) != 1 or changed[0][1].strip() != row["new"]:
        return "the gate copy does not differ from the gold copy in exactly the row's line"
    return None


def run_eqy(folder, config, jobs, timeout, setup_only=False):
    """Runs eqy in folder. Returns (return code or None on time-out, seconds)."""
    start = time.time()
    command = ["eqy", "-f", "-j", str(jobs), "-d", "work"] + (["-m"] if setup_only else []) + [config]
    with open(os.path.join(folder, "eqy.log"), "a") as log:
        try:
            code = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            code = None
    return code, time.time() - start


def partition_results(folder, order):
    """Maps each partition to (strategy that decided it, status), trying strategies in order."""
    results = {}
    for path in glob.glob(os.path.join(folder, "work", "strategies", "*")):
        decided = None
        for strategy in order:
            status_file = os.path.join(path, strategy, "status")
            if not os.path.exists(status_file):
                continue
            words = open(status_file).read().split()
            status = words[0] if words else "ERROR"
            if "(cached)" not in words:
                decided = (strategy, status)
            if status == "PASS":
                break
        if decided:
            results[os.path.basename(path)] = decided
    return results


def proof_options(text):
    """The control directive, the unmatched nets and the strategies of an .eqy file."""
    control = re.search(r"^#\s*control\s+(M\d+)\s+(.+)$", text, re.MULTILINE)
    unmatched = sorted(set(re.findall(r"^(?:gold|gate)-nomatch\s+(\S+)$", text, re.MULTILINE)))
    strategies = re.findall(r"^\[strategy (\S+)\]\n((?:[^\[\n].*\n?)*)", text, re.MULTILINE)
    return control, unmatched, strategies


def holding_partitions(folder, names):
    """Partitions whose netlist holds a wire of one of the names."""
    # A name inside a generate scope is written with escaped brackets in the .eqy file
    names = [name.replace("\\", "") for name in names]
    found = []
    for path in sorted(glob.glob(os.path.join(folder, "work", "partitions", "*.il"))):
        text = open(path).read()
        if any(re.search(r"^\s*wire\b.*\s\\" + re.escape(name) + r"$", text, re.MULTILINE)
               for name in names):
            found.append(os.path.basename(path)[:-3])
    return found


def describe(strategies):
    parts = []
    for name, body in strategies:
        settings = dict(line.split(None, 1) for line in body.strip().split("\n") if " " in line)
        if settings.get("use") == "sat":
            parts.append(f"{name}: yosys sat k-induction, depth {settings.get('depth', '5')}")
        elif settings.get("use") == "sby":
            engine = settings.get("engine", "smtbmc")
            if engine.startswith("abc pdr"):
                parts.append(f"{name}: sby abc pdr, unbounded")
            else:
                parts.append(f"{name}: sby {engine} k-induction, depth {settings.get('depth', '5')}")
        else:
            parts.append(f"{name}: {settings.get('use')}")
    return "; ".join(parts)


def prove(row, rows, jobs, timeout):
    """Returns (passed, lines of the report)."""
    config = os.path.abspath(os.path.join(PROOFS, row["id"] + ".eqy"))
    text = open(config).read()
    control, unmatched, strategies = proof_options(text)
    names = [name for name, _ in strategies]
    unbounded = [name for name, body in strategies if re.search(r"^engine abc pdr", body, re.MULTILINE)]
    if not unmatched or len(names) != 2 or unbounded != names[1:]:
        return False, [f"{row['id']}  no proof    {config} needs nomatch lines, a first strategy "
                       f"and a second one with engine abc pdr"]
    report = []

    folder = os.path.join(WORK, row["id"])
    problem = prepare(folder, row)
    if problem:
        return False, [f"{row['id']}  not proved  {problem}"]

    # Partitions that hold an unmatched register carry the difference of the reset values,
    # so they are pinned to the unbounded engine. The others are cut at every register.
    code, _ = run_eqy(folder, config, jobs, timeout, setup_only=True)
    pinned = holding_partitions(folder, unmatched) if code == 0 else []
    if not pinned:
        return False, [f"{row['id']}  not proved  no partition holds {' '.join(unmatched)}; "
                       f"see {folder}/eqy.log"]
    header = f"[strategy {names[1]}]\n"
    pinned_config = os.path.abspath(os.path.join(folder, "pinned.eqy"))
    with open(pinned_config, "w") as handle:
        handle.write(text.replace(header, header + "".join(f"pin {p}\n" for p in pinned)))
    code, seconds = run_eqy(folder, pinned_config, jobs, timeout)

    results = partition_results(folder, names)
    counts = {}
    for strategy, status in results.values():
        if status == "PASS":
            counts[strategy] = counts.get(strategy, 0) + 1
    summary = ", ".join(f"{counts[name]} by {name}" for name in names if name in counts)
    wrong = [p for p in pinned if results.get(p) != (names[1], "PASS")]
    if code == 0 and not wrong:
        report.append(f"{row['id']}  proved      {len(results)} partitions ({summary}) in "
                      f"{seconds:.0f} s; {describe(strategies)}")
        report.append(f"      {names[1]} on {' '.join(pinned)}")
        passed = True
    else:
        failed = sorted(f"{p} ({status})" for p, (_, status) in results.items() if status != "PASS")
        reason = "time-out" if code is None else f"eqy exit {code}"
        report.append(f"{row['id']}  not proved  {reason} after {seconds:.0f} s; see {folder}/eqy.log")
        if failed:
            report.append(f"      open: {' '.join(failed[:8])}")
        passed = False

    # The same set-up must refute a known fault of the file in the named partitions, or the
    # proof above could not have failed either.
    if control:
        control_row = next((r for r in rows if r["id"] == control.group(1)), None)
        partitions = control.group(2).split()
        folder = os.path.join(WORK, row["id"] + "-control")
        if control_row is None or control_row["file"] != row["file"]:
            return False, report + [f"      control {control.group(1)} is not a row of {row['file']}"]
        problem = prepare(folder, control_row)
        if problem:
            return False, report + [f"      control {control_row['id']}: {problem}"]
        body = text[:text.index("[strategy ")]
        body += "[strategy control]\nuse sby\nengine abc pdr\n"
        body += "".join(f"apply {name}\n" for name in partitions)
        body += "noapply *\n\n[strategy skip]\nuse dummy\n"
        control_config = os.path.abspath(os.path.join(folder, "control.eqy"))
        with open(control_config, "w") as handle:
            handle.write(body)
        run_eqy(folder, control_config, jobs, timeout)
        results = partition_results(folder, ["control", "skip"])
        refuted = [name for name in partitions if results.get(name, ("", ""))[1] == "FAIL"]
        if refuted:
            report.append(f"      control {control_row['id']} refuted in {' '.join(refuted)}")
        else:
            report.append(f"      control {control_row['id']} NOT refuted; see {folder}/eqy.log")
            passed = False
    return passed, report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--jobs", type=int, default=2, help="partitions eqy runs at once")
    parser.add_argument("--timeout", type=float, default=7200, help="seconds for one eqy run")
    parser.add_argument("--only", nargs="+", metavar="ID", help="rows to prove, by default the "
                        "rows in state equivalent")
    args = parser.parse_args()

    if shutil.which("eqy") is None:
        sys.exit("error: eqy is not installed")
    rows = read_table(args.table)
    ids = args.only or [row["id"] for row in rows if row["state"] == "equivalent"]
    failures = []
    for key in ids:
        row = next((r for r in rows if r["id"] == key), None)
        if row is None or not os.path.exists(os.path.join(PROOFS, key + ".eqy")):
            print(f"{key}  no proof    no such row or no {PROOFS}/{key}.eqy")
            failures.append(key)
            continue
        passed, report = prove(row, rows, args.jobs, args.timeout)
        print("\n".join(report), flush=True)
        if not passed:
            failures.append(key)
    print(f"{len(ids) - len(failures)} of {len(ids)} proofs hold")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
