#!/usr/bin/env python3
"""Run the one-way isolation proof with SymbiYosys and summarize the results.

For each sender a cover run first finds the earliest cycle at which the one-way mode can
be live, and the bounded proof then checks the assertions from that cycle to its depth.
"""

import argparse
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parents[2]
TEMPLATE = ROOT / "dv" / "formal" / "ipn_iso.sby"
HARNESS = ROOT / "dv" / "formal" / "ipn_iso_harness.sv"
RTL_LIST = ROOT / "rtl" / "ipn.f"
MACRO_LIST = ROOT / "dv" / "macros" / "macros.f"
TRACE_TOOL = ROOT / "dv" / "formal" / "iso_trace.py"


def rtl_files():
    """The RTL and the macro models, which a smaller IPN_RAM_FLOP_MAX_BITS brings in."""
    files = []
    for listing in (RTL_LIST, MACRO_LIST):
        for line in listing.read_text().splitlines():
            line = line.split("//")[0].split("#")[0].strip()
            if line and not line.startswith("+"):
                files.append(str(ROOT / line))
    return files


def pairs(text):
    """Split "NAME=VALUE NAME=VALUE" into a list of (name, value)."""
    result = []
    for item in text.split():
        name, sep, value = item.partition("=")
        if not sep or not name or not value:
            sys.exit(f"error: '{item}' is not NAME=VALUE")
        result.append((name, value))
    return result


def write_job(args, sender, kind, skip):
    text = TEMPLATE.read_text()
    fields = {
        "MODE": "cover" if kind == "reach" else "bmc",
        "DEPTH": str(args.reach_depth if kind == "reach" else args.depth),
        "SKIP": f"skip {skip}" if skip else "",
        "ENGINE": args.reach_engine if kind == "reach" else args.engine,
        "DEFINES": " ".join(f"-D IPN_{name}={value}" for name, value in pairs(args.sizes)),
        "PARAMS": " ".join(f"-G {name}={value}" for name, value in pairs(args.params)),
        "ROOT": str(ROOT),
        "FILES": " ".join(rtl_files() + [str(HARNESS)]),
    }
    for name, value in fields.items():
        text = text.replace(f"@{name}@", value)
    left = re.findall(r"@[A-Z_]+@", text)
    if left:
        sys.exit(f"error: {TEMPLATE.name} has fields that the runner does not fill: {left}")
    job = pathlib.Path(args.out) / f"{args.name}_{sender}_{kind}"
    if job.exists():
        shutil.rmtree(job)
    sby = job.with_suffix(".sby")
    sby.write_text(text)
    return sby, job


def run_sby(args, sender, kind, skip=None):
    sby, job = write_job(args, sender, kind, skip)
    log = job.with_suffix(".log")
    start = time.monotonic()
    with open(log, "w") as out:
        # The solvers run below sby, so a time-out ends the whole process group
        process = subprocess.Popen(["sby", "-d", str(job), str(sby), sender], stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            code = None
    seconds = time.monotonic() - start
    text = log.read_text(errors="replace")
    status = "TIMEOUT" if code is None else "ERROR"
    done = re.search(r"DONE \((\w+), rc=\d+\)", text)
    if code is not None and done:
        status = done.group(1)
    return status, seconds, text, log


def run_sender(args, sender):
    lines = []
    skip = args.skip
    if skip is None:
        status, seconds, text, log = run_sby(args, sender, "reach")
        # btormc counts bounds from one, the traces count steps from zero
        reached = re.search(r"reached cover statement .* step (\d+)", text)
        bound = re.search(r"property 0 reachable at bound k = (\d+)", text)
        lines.append(f"{sender} reach: {status} in {seconds:.0f} s, log {log}")
        if status != "PASS" or not (reached or bound):
            lines.append("  the one-way mode was not reached, so nothing was checked")
            print("\n".join(lines), flush=True)
            return False
        skip = int(reached.group(1)) if reached else int(bound.group(1)) - 1
        lines.append(f"  one-way mode first live at step {skip}")

    status, seconds, text, log = run_sby(args, sender, "bmc", skip)
    lines.append(f"{sender} bmc: {status} in {seconds:.0f} s, depth {args.depth}, "
                 f"checked from step {skip}, log {log}")
    failed = re.search(r"Checking assertions in step (\d+)\.\.[^\n]*\n(?:[^\n]*waiting[^\n]*\n)*"
                       r"[^\n]*BMC failed", text)
    if failed:
        lines.append(f"  assertion failed at step {failed.group(1)}")
    for trace in re.finditer(r"counterexample trace[^:]*: (\S+\.vcd)", text):
        lines.append(f"  trace {trace.group(1)}")
        parted = subprocess.run([sys.executable, str(TRACE_TOOL), trace.group(1)],
                                capture_output=True, text=True)
        lines.extend("  " + line for line in parted.stdout.splitlines()[:args.trace_lines])
    if status == "PASS":
        lines.append(f"  no difference on the sender's port up to step {args.depth - 1}")
    print("\n".join(lines), flush=True)
    # Time-outs, errors and undecided runs are failures
    return status == "PASS"


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--senders", default="host", help="host, secure or both, comma separated")
    parser.add_argument("--depth", type=int, default=51, help="BMC depth in cycles")
    parser.add_argument("--reach-depth", type=int, default=50,
                        help="depth of the search for the live mode")
    parser.add_argument("--skip", type=int, default=None,
                        help="check from this step on, without the search for the live mode")
    parser.add_argument("--sizes", default="", help="size defines, NAME=VALUE without IPN_")
    parser.add_argument("--params", default="", help="harness parameters, NAME=VALUE")
    parser.add_argument("--engine", default="smtbmc bitwuzla",
                        help="engine line of the bounded proof")
    parser.add_argument("--reach-engine", default="btor btormc",
                        help="engine line of the search for the live mode")
    parser.add_argument("--name", default="iso", help="prefix of the work folders")
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per job")
    parser.add_argument("--trace-lines", type=int, default=40,
                        help="lines of a counterexample's differences to print")
    args = parser.parse_args()

    for tool in ("sby", "yosys"):
        if shutil.which(tool) is None:
            sys.exit(f"error: {tool} is not installed")
    os.makedirs(args.out, exist_ok=True)

    senders = [sender.strip() for sender in args.senders.split(",") if sender.strip()]
    for sender in senders:
        if sender not in ("host", "secure"):
            sys.exit(f"error: no sender named {sender}")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda sender: run_sender(args, sender), senders))
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
