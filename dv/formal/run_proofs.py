#!/usr/bin/env python3
"""Run the unit proofs of proofs.tsv, or the planted faults of mutants.tsv, with SymbiYosys."""

import argparse
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parents[2]
FORMAL = ROOT / "dv" / "formal"
ENGINE_PROGRAMS = {"yices": "yices-smt2", "bitwuzla": "bitwuzla", "boolector": "boolector",
                   "z3": "z3", "pdr": "yosys-abc", "btormc": "btormc"}


def read_table(path):
    with open(path) as handle:
        rows = [line for line in handle if line.strip() and not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def source_path(name, rtl):
    return str(ROOT / name) if "/" in name else str(rtl / name)


def write_job(proof, rtl, job):
    defines = []
    if proof["sizes"] != "-":
        defines = [f"-D IPN_{item}" for item in proof["sizes"].split(",")]
    # Arrays stay in flops, so the solver sees them and not the macro models
    defines.append("-D IPN_RAM_FLOP_MAX_BITS=1000000000")
    params = []
    if proof["params"] != "-":
        params = [f"-G {item}" for item in proof["params"].split(",")]
    files = [source_path(name, rtl) for name in proof["files"].split(",")]
    for name in files:
        if not os.path.isfile(name):
            sys.exit(f"error: {proof['name']}: {name} is missing")
    mode = proof["mode"]
    engine = proof["engine"]
    extra = "memory_map\nopt_clean\n" if engine.startswith("abc") else ""
    text = (
        f"[options]\nmode {mode}\ndepth {proof['depth']}\nmulticlock off\n\n"
        f"[engines]\n{engine}\n\n"
        f"[script]\nread_slang {' '.join(defines)} -I {rtl} --top {proof['top']} "
        f"{' '.join(params)} {' '.join(files)}\n"
        f"prep -top {proof['top']}\n{extra}"
    )
    if job.exists():
        shutil.rmtree(job)
    sby = job.with_suffix(".sby")
    sby.write_text(text)
    return sby


def failed_properties(log):
    """Names of the assertions a counterexample broke, from the sby log."""
    names = set()
    if log.is_file():
        for line in log.read_text().splitlines():
            if "failed assertion" in line:
                names.add(line.split("failed assertion", 1)[1].split()[0].split(".")[-1])
    return ",".join(sorted(names)) or "-"


def kind(proof):
    return "unbounded" if proof["mode"] == "prove" else f"depth {proof['depth']}"


def run_sby(proof, rtl, job, timeout):
    """Returns (status, seconds): PASS, FAIL, UNKNOWN, ERROR or TIMEOUT.

    Only PASS passes a proof. An undecided induction (UNKNOWN), an error or a time-out fails.
    """
    sby = write_job(proof, rtl, job)
    log = job.with_suffix(".log")
    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(["sby", "-f", "-d", str(job), str(sby)], stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            return "TIMEOUT", time.monotonic() - start
    seconds = time.monotonic() - start
    status_file = job / "status"
    if not status_file.is_file():
        return "ERROR", seconds
    words = status_file.read_text().split()
    status = words[0] if words else "ERROR"
    if status not in ("PASS", "FAIL", "UNKNOWN"):
        status = "ERROR"
    # A PASS must come with a zero return code as well
    if status == "PASS" and process.returncode != 0:
        status = "ERROR"
    return status, seconds


def check_engines(proofs):
    missing = set()
    for proof in proofs:
        for word in proof["engine"].split()[1:]:
            program = ENGINE_PROGRAMS.get(word)
            if program and not shutil.which(program):
                missing.add(program)
    for program in ("sby", "yosys"):
        if not shutil.which(program):
            missing.add(program)
    return sorted(missing)


def plant(mutant, rtl):
    """Copies rtl/ and changes the mutant's one line. Returns why it could not be."""
    if rtl.exists():
        shutil.rmtree(rtl)
    shutil.copytree(ROOT / "rtl", rtl)
    path = rtl / pathlib.Path(mutant["file"]).name
    lines = path.read_text().split("\n")
    number = int(mutant["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == mutant["old"]):
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == mutant["old"]]
        if len(matches) != 1:
            return f"line {number} is gone ({len(matches)} lines hold its old text)"
        number = matches[0]
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + mutant["new"]
    path.write_text("\n".join(lines))
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--proofs", default=str(FORMAL / "proofs.tsv"))
    parser.add_argument("--mutants", help="table of planted faults, each expected to fail")
    parser.add_argument("--only", default="", help="comma separated proof names")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--out", default=str(ROOT / "build" / "formal" / "units"))
    args = parser.parse_args()

    proofs = {row["name"]: row for row in read_table(args.proofs)}
    wanted = [name for name in args.only.split(",") if name]
    for name in wanted:
        if name not in proofs:
            sys.exit(f"error: no proof named {name}")
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    if args.mutants:
        mutants = [row for row in read_table(args.mutants)
                   if not wanted or row["proof"] in wanted]
        for row in mutants:
            if row["proof"] not in proofs:
                sys.exit(f"error: {row['id']} names no proof ({row['proof']})")
        # A mutant runs its proof as a bounded check to the row's depth, without the helper
        # invariants, so that only a counterexample to the property itself kills it
        jobs = []
        for row in mutants:
            proof = dict(proofs[row["proof"]], mode="bmc", depth=row["depth"])
            params = [] if proof["params"] == "-" else proof["params"].split(",")
            proof["params"] = ",".join(params + ["INVARIANTS=0"])
            jobs.append((row["id"], proof, row))
    else:
        jobs = [(name, proofs[name], None) for name in (wanted or proofs)]
    if not jobs:
        sys.exit("error: nothing to run")

    missing = check_engines([proof for _, proof, _ in jobs])
    if missing:
        print(f"error: not installed: {', '.join(missing)}", file=sys.stderr)
        return 1

    def run(item):
        name, proof, mutant = item
        rtl = ROOT / "rtl"
        if mutant:
            rtl = out / name / "rtl"
            problem = plant(mutant, rtl)
            if problem:
                return "ERROR", 0.0, problem
        job = out / (name if not mutant else f"{name}_{proof['name']}")
        status, seconds = run_sby(proof, rtl, job, args.timeout)
        return status, seconds, failed_properties(job.with_suffix(".log"))

    results = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for item, result in zip(jobs, pool.map(run, jobs)):
            results[item[0]] = result
            status, seconds, note = result
            print(f"{item[0]:14} {item[1]['name']:14} {status:8} {seconds:7.1f} s {note}", flush=True)

    table = out / ("mutants.tsv" if args.mutants else "results.tsv")
    failed = 0
    with open(table, "w") as handle:
        if args.mutants:
            handle.write("id\tproof\tstatus\tseconds\tresult\tfailed\n")
        else:
            handle.write("proof\tkind\tengine\tstatus\tseconds\n")
        for name, proof, mutant in jobs:
            status, seconds, note = results[name]
            if mutant:
                # Only a counterexample kills a mutant: an error or a time-out proves nothing
                result = "killed" if status == "FAIL" else "survived"
                if status in ("ERROR", "TIMEOUT"):
                    result = "error"
                failed += result != "killed"
                handle.write(f"{name}\t{proof['name']}\t{status}\t{seconds:.0f}\t{result}\t{note}\n")
            else:
                failed += status != "PASS"
                handle.write(f"{name}\t{kind(proof)}\t{proof['engine']}\t{status}\t{seconds:.0f}\n")
    passed = len(jobs) - failed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
