#!/usr/bin/env python3
"""Formal runs of make formal and make formal-iso with SymbiYosys and Yosys.

  units    the unit proofs of proofs.tsv
  mutants  the planted faults of mutants.tsv, each run as a bounded check of its proof
  cone     the structural check that composes the isolation proofs along the wiring
  iso      the bounded two-copy isolation proof of the whole bridge
"""

import argparse
import collections
import csv
import json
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
FORMAL = ROOT / "dv" / "formal"
ENGINE_PROGRAMS = {"yices": "yices-smt2", "bitwuzla": "bitwuzla", "boolector": "boolector",
                   "z3": "z3", "pdr": "yosys-abc", "bmc3": "yosys-abc", "btormc": "btormc"}
SENDERS = ("host", "secure")


def read_table(path):
    with open(path) as handle:
        rows = [line for line in handle if line.strip() and not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def pairs(text, separator=None):
    """Split "NAME=VALUE NAME=VALUE" into a list of (name, value)."""
    result = []
    for item in text.split(separator):
        item = item.strip()
        if not item or item == "-":
            continue
        name, sep, value = item.partition("=")
        if not sep or not name or not value:
            sys.exit(f"error: '{item}' is not NAME=VALUE")
        result.append((name, value))
    return result


def rtl_files(rtl=None):
    """The RTL and the macro models, which a smaller IPN_RAM_FLOP_MAX_BITS brings in. A
    copy of rtl/ (with a planted fault) stands in for rtl/ when given."""
    files = []
    for listing in (ROOT / "rtl" / "ipn.f", ROOT / "dv" / "macros" / "macros.f"):
        for line in listing.read_text().splitlines():
            line = line.split("//")[0].split("#")[0].strip()
            if line and not line.startswith("+"):
                path = ROOT / line
                if rtl and line.startswith("rtl/"):
                    path = pathlib.Path(rtl) / line[len("rtl/"):]
                files.append(str(path))
    return files


def missing_tools(engines, extra=()):
    missing = set()
    for engine in engines:
        for word in engine.split()[1:]:
            program = ENGINE_PROGRAMS.get(word)
            if program and not shutil.which(program):
                missing.add(program)
    for program in ("sby", "yosys") + tuple(extra):
        if not shutil.which(program):
            missing.add(program)
    return sorted(missing)


def run_process(command, log, timeout):
    """Runs a command in its own process group. Returns (return code or None, seconds)."""
    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The solvers run below sby, so a time-out ends the whole process group
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            code = None
    return code, time.monotonic() - start


def run_sby(text, job, timeout, task=None):
    """Returns (status, seconds): PASS, FAIL, UNKNOWN, ERROR or TIMEOUT.

    Only PASS passes a proof. An undecided induction (UNKNOWN), an error or a time-out fails.
    """
    if job.exists():
        shutil.rmtree(job)
    sby = job.with_suffix(".sby")
    sby.write_text(text)
    log = job.with_suffix(".log")
    command = ["sby", "-f", "-d", str(job), str(sby)] + ([task] if task else [])
    code, seconds = run_process(command, log, timeout)
    if code is None:
        return "TIMEOUT", seconds
    status_file = job / "status"
    words = status_file.read_text().split() if status_file.is_file() else []
    status = words[0] if words else "ERROR"
    if status not in ("PASS", "FAIL", "UNKNOWN"):
        status = "ERROR"
    # A PASS must come with a zero return code as well
    if status == "PASS" and code != 0:
        status = "ERROR"
    return status, seconds


def failed_properties(log):
    """Names of the assertions a counterexample broke, from the sby log."""
    names = set()
    if log.is_file():
        for line in log.read_text().splitlines():
            if "failed assertion" in line:
                names.add(line.split("failed assertion", 1)[1].split()[0].split(".")[-1])
    return ",".join(sorted(names)) or "-"


# ----------------------------------------------------------------------
# Unit proofs and planted faults

def unit_job(proof, rtl):
    defines = [f"-D IPN_{name}={value}" for name, value in pairs(proof["sizes"], ",")]
    # Arrays stay in flops, so the solver sees them and not the macro models
    defines.append("-D IPN_RAM_FLOP_MAX_BITS=1000000000")
    params = [f"-G {name}={value}" for name, value in pairs(proof["params"], ",")]
    files = [str(ROOT / name) if "/" in name else str(rtl / name)
             for name in proof["files"].split(",")]
    for name in files:
        if not os.path.isfile(name):
            sys.exit(f"error: {proof['name']}: {name} is missing")
    engine = proof["engine"]
    extra = "memory_map\nopt_clean\n" if engine.startswith("abc") else ""
    return (
        f"[options]\nmode {proof['mode']}\ndepth {proof['depth']}\nmulticlock off\n\n"
        f"[engines]\n{engine}\n\n"
        f"[script]\nread_slang {' '.join(defines)} -I {rtl} --top {proof['top']} "
        f"{' '.join(params)} {' '.join(files)}\n"
        f"prep -top {proof['top']}\n{extra}"
    )


def kind(proof):
    return "unbounded" if proof["mode"] == "prove" else f"depth {proof['depth']}"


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


def run_units(args, mutants_path=None):
    proofs = {row["name"]: row for row in read_table(args.proofs)}
    wanted = [name for name in args.only.split(",") if name]
    for name in wanted:
        if name not in proofs:
            sys.exit(f"error: no proof named {name}")
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    if mutants_path:
        mutants = [row for row in read_table(mutants_path)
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
            harness = [ROOT / name for name in proof["files"].split(",") if "/" in name]
            if any("INVARIANTS" in path.read_text() for path in harness if path.is_file()):
                params.append("INVARIANTS=0")
            proof["params"] = ",".join(params) or "-"
            jobs.append((row["id"], proof, row))
    else:
        jobs = [(name, proofs[name], None) for name in (wanted or proofs)]
    if not jobs:
        sys.exit("error: nothing to run")

    missing = missing_tools({proof["engine"] for _, proof, _ in jobs})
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
        status, seconds = run_sby(unit_job(proof, rtl), job, args.timeout)
        return status, seconds, failed_properties(job.with_suffix(".log"))

    results = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for item, result in zip(jobs, pool.map(run, jobs)):
            results[item[0]] = result
            status, seconds, note = result
            print(f"{item[0]:16} {item[1]['name']:16} {status:8} {seconds:7.1f} s {note}",
                  flush=True)

    table = out / ("mutants.tsv" if mutants_path else "results.tsv")
    failed = 0
    with open(table, "w") as handle:
        if mutants_path:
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
    print(f"{len(jobs) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


# ----------------------------------------------------------------------
# Structural check of the isolation argument

def mode_constants(sender, epoch):
    """Nets held constant while the mode is checked: no global reset and no COMMIT write,
    so the commit sequencer stays idle and the live bank, with the sender's one-way mode,
    keeps its value."""
    direction = 0 if sender == "host" else 1
    return [
        ("rst_n", "1'b1"),
        ("u_ctrl_regs.commit_start", "1'b0"),
        ("u_ctrl_regs.u_commit_seq.state_reg", "3'd0"),
        ("u_ctrl_regs.u_commit_seq.live_epoch_reg", f"1'b{epoch}"),
        ("live_epoch", f"1'b{epoch}"),
        (f"oneway_enable[{epoch}]", "1'b1"),
        (f"oneway_dir[{epoch}]", f"1'b{direction}"),
    ]


def expand(text, sender):
    index = SENDERS.index(sender)
    for key, value in (("{x}", str(index)), ("{y}", str(1 - index)), ("{xn}", sender),
                       ("{yn}", SENDERS[1 - index])):
        text = text.replace(key, value)
    return text


def cone_netlists(args, out, cuts):
    """One flattened netlist per sender and live epoch, with the mode constants applied and
    every open or const cut made a free signal before the constants are propagated."""
    defines = " ".join(f"-D IPN_{name}={value}" for name, value in pairs(args.sizes))
    elaborated = out / "elaborated.il"
    script = out / "elaborate.ys"
    rtl = pathlib.Path(args.rtl).resolve() if args.rtl else ROOT / "rtl"
    script.write_text(f"read_slang {defines} -I {rtl} --top ipn_top "
                      f"{' '.join(rtl_files(args.rtl))}\nprep -top ipn_top\nflatten\nopt_clean\n"
                      f"write_rtlil {elaborated}\n")
    code, seconds = run_process(["yosys", "-q", "-l", str(out / "elaborate.log"), str(script)],
                                out / "elaborate.out", args.timeout)
    if code != 0 or not elaborated.is_file():
        return None, seconds

    def reduce(item):
        sender, epoch = item
        path = out / f"cone_{sender}_{epoch}.json"
        lines = [f"read_rtlil {elaborated}"]
        lines += [f"connect -set {net} {value}" for net, value in mode_constants(sender, epoch)]
        # A cut takes every alias of its signal inside the unit that reads it, so that no
        # reader keeps the old driver and no constant folds across the cut. A unit's ports
        # keep their names, which the check starts from.
        for cut in cuts:
            signal = expand(cut["signal"], sender)
            if cut["module"] == "-":
                scope = signal.rsplit(".", 1)[0]
                # The name stays even where a value cut leaves the signal unread. A value
                # cut takes its constant after this pass (substitute_values).
                lines.append(f"setattr -set keep 1 w:{signal}")
                if cut["kind"] != "value":
                    lines.append(f"cutpoint w:{signal} %a w:{scope}.* %i")
                continue
            for part, kind_ in unit_parts(cut):
                prefix = f"{signal}.{part + '.' if part else ''}"
                for direction in ("input", "output"):
                    lines += [f"setattr -set keep 1 w:{prefix}{port}"
                              for port in module_ports(kind_, direction)]
        values = [cut for cut in cuts if cut["kind"] == "value"]
        first = path.with_name(path.stem + "_cut.json") if values else path
        lines += ["opt -full", "opt_clean", f"write_json -noscopeinfo {first}"]
        job = out / f"cone_{sender}_{epoch}"
        job.with_suffix(".ys").write_text("\n".join(lines) + "\n")
        code, _ = run_process(["yosys", "-q", "-l", str(job.with_suffix(".log")),
                               str(job.with_suffix(".ys"))], job.with_suffix(".out"), args.timeout)
        if code != 0 or not first.is_file():
            return None, f"yosys failed, log {job.with_suffix('.log')}"
        if not values:
            return path, None
        # The proved constants go in place of their nets, and a second pass folds them
        middle = path.with_name(path.stem + "_value.json")
        problem = substitute_values(first, middle, [(expand(cut["signal"], sender),
                                                     cut["outputs"]) for cut in values])
        if problem:
            return None, problem
        fold = out / f"cone_{sender}_{epoch}_value"
        fold.with_suffix(".ys").write_text(f"read_json {middle}\nopt -full\nopt_clean\n"
                                           f"write_json -noscopeinfo {path}\n")
        code, _ = run_process(["yosys", "-q", "-l", str(fold.with_suffix(".log")),
                               str(fold.with_suffix(".ys"))], fold.with_suffix(".out"),
                              args.timeout)
        if code != 0 or not path.is_file():
            return None, f"yosys failed, log {fold.with_suffix('.log')}"
        return path, None

    items = [(sender, epoch) for sender in SENDERS for epoch in (0, 1)]
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(reduce, items))
    seconds += time.monotonic() - start
    for (sender, epoch), (_, problem) in zip(items, results):
        if problem:
            print(f"sender {sender}, live epoch {epoch}: {problem}")
    if not all(path for path, _ in results):
        return None, seconds
    return dict(zip(items, (path for path, _ in results))), seconds


def constant_bits(text, width):
    """The bits of a Verilog constant (1'b0, 8'h3f, 12), least significant first."""
    match = re.fullmatch(r"(?:(\d+)'([bdh]))?([0-9a-fA-F_]+)", text.strip())
    if not match:
        return None
    size, base, digits = match.groups()
    try:
        value = int(digits.replace("_", ""), {"b": 2, "h": 16}.get(base, 10))
    except ValueError:
        return None
    if (size and int(size) != width) or value >= 1 << width:
        return None
    return [str((value >> index) & 1) for index in range(width)]


def substitute_values(source, target, values):
    """Puts each proved constant in place of its net. Every name of the net shares its bits
    in the netlist, so every alias takes the value, and the cell that drove the net is left
    driving a fresh bit that nothing reads. Returns why it could not be done."""
    netlist = json.load(open(source))
    module = netlist["modules"]["ipn_top"]
    nets = module["netnames"]
    constant = {}
    for name, text in values:
        if name not in nets:
            return f"value cut {name}: not in the netlist"
        bits = nets[name]["bits"]
        value = constant_bits(text, len(bits))
        if value is None:
            return f"value cut {name}: {text} is no constant of its {len(bits)} bits"
        for b, v in zip(bits, value):
            if isinstance(b, int):
                constant[b] = v
            elif b != v:
                return f"value cut {name}: the netlist holds it at {b}, not {v}"
    for name, port in module["ports"].items():
        if port["direction"] == "input" and constant.keys() & set(port["bits"]):
            return f"value cut on the input {name} of the bridge"
    fresh = 1 + max(b for net in nets.values() for b in net["bits"] if isinstance(b, int))
    for name, cell in module["cells"].items():
        for port, bits in cell["connections"].items():
            direction = cell.get("port_directions", {}).get(port)
            if direction not in ("input", "output"):
                return f"cell {name}: port {port} has no direction in the netlist"
            output = direction == "output"
            for index, b in enumerate(bits):
                if b in constant:
                    if output:
                        bits[index] = fresh
                        fresh += 1
                    else:
                        bits[index] = constant[b]
    for net in list(nets.values()) + list(module["ports"].values()):
        net["bits"] = [constant.get(b, b) if isinstance(b, int) else b for b in net["bits"]]
    with open(target, "w") as handle:
        json.dump(netlist, handle)
    return None


BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$bweqx"}
FLOPS = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$aldffe",
         "$dffsr", "$dffsre", "$ff"}


def bit_graph(module):
    """For every driven bit, the bits it depends on. Bitwise
    cells, multiplexers, flops and memories are followed bit by bit, every other cell
    from all its inputs to all its outputs."""
    deps = {}
    # Word selects by a pointer times a constant record width. A shift amount is a product
    # (or its negation) moved up by a few constant zero bits.
    def scaled(bits, products):
        zeros = 0
        while zeros < len(bits) and bits[zeros] == "0":
            zeros += 1
        run = []
        for b in bits[zeros:]:
            if not isinstance(b, int):
                break
            run.append(b)
        rest = bits[zeros + len(run):]
        for product, factor in products.items():
            # The whole product, with nothing but zeros or its sign above it
            if run and product == tuple(run) and len(set(rest)) <= 1:
                return factor << zeros
        return 1 << zeros

    factors = {}
    for cell in module["cells"].values():
        if cell["type"] == "$mul":
            for port, other in (("A", "B"), ("B", "A")):
                bits = cell["connections"][port]
                other_width = len(cell["connections"][other])
                if all(b in ("0", "1") for b in bits):
                    value = int("".join(reversed(bits)), 2)
                    product = cell["connections"]["Y"]
                    # Only a product that never wraps is a multiple of the factor
                    if value and ((1 << other_width) - 1) * value < (1 << len(product)):
                        factors[tuple(product)] = value
    for cell in module["cells"].values():
        if cell["type"] == "$neg":
            stride = scaled(cell["connections"]["A"], factors)
            if stride > 1:
                factors[tuple(cell["connections"]["Y"])] = stride
    for name, cell in module["cells"].items():
        kind_ = cell["type"]
        params = cell["parameters"]
        conn = cell["connections"]
        inputs = [p for p, d in cell["port_directions"].items() if d == "input"]

        def bit(port, index):
            bits = conn.get(port, [])
            if index < len(bits):
                return [bits[index]]
            signed = f"{port}_SIGNED" in params and int(params[f"{port}_SIGNED"], 2)
            return [bits[-1]] if signed and bits else []

        if kind_ == "$mem_v2":
            width = int(params["WIDTH"], 2)
            reads = int(params["RD_PORTS"], 2)
            writes = int(params["WR_PORTS"], 2)
            abits = len(conn["RD_ADDR"]) // max(reads, 1)
            common = conn["WR_ADDR"] + conn.get("WR_CLK", [])
            for port in range(reads):
                control = (conn["RD_ADDR"][port * abits:(port + 1) * abits] +
                           conn["RD_EN"][port:port + 1] + conn["RD_SRST"][port:port + 1] +
                           conn["RD_ARST"][port:port + 1])
                for index in range(width):
                    out_bit = conn["RD_DATA"][port * width + index]
                    deps[out_bit] = (common + control +
                                     [conn["WR_DATA"][w * width + index] for w in range(writes)] +
                                     [conn["WR_EN"][w * width + index] for w in range(writes)])
            continue
        for port, direction in cell["port_directions"].items():
            if direction != "output":
                continue
            for index, out_bit in enumerate(conn.get(port, [])):
                if kind_ in BITWISE:
                    sources = sum((bit(p, index) for p in inputs), [])
                elif kind_ == "$mux":
                    sources = bit("A", index) + bit("B", index) + conn["S"]
                elif kind_ == "$bwmux":
                    sources = bit("A", index) + bit("B", index) + bit("S", index)
                elif kind_ == "$pmux":
                    width = len(conn["A"])
                    cases = conn["B"]
                    sources = (bit("A", index) + conn["S"] +
                               [cases[k * width + index] for k in range(len(cases) // width)])
                elif kind_ == "$bmux":
                    width = int(params["WIDTH"], 2)
                    words = len(conn["A"]) // width
                    sources = [conn["A"][k * width + index] for k in range(words)] + conn["S"]
                elif kind_ == "$demux":
                    width = int(params["WIDTH"], 2)
                    sources = bit("A", index % width) + conn["S"]
                elif kind_ in ("$shiftx", "$shift", "$shr", "$sshr", "$shl", "$sshl"):
                    stride = scaled(conn["B"], factors)
                    # A shift by a multiple of the stride, either way, keeps a bit in its class
                    sources = conn["A"][index % stride::stride] + conn["B"]
                elif kind_ in FLOPS:
                    sources = bit("D", index)
                    for p in ("EN", "SRST", "ARST", "AL"):
                        sources += conn.get(p, [])
                    for p in ("CLR", "SET", "AD"):
                        sources += bit(p, index) if p in conn else []
                else:
                    sources = sum((conn.get(p, []) for p in inputs), [])
                deps[out_bit] = sources
    return deps


def port_side(name, sender):
    if name.startswith("s_axil") or name in ("clk", "rst_n", "irq"):
        return "shared"
    bare = name[2:] if name[:2] in ("s_", "m_") else name
    return "x" if bare.startswith(sender + "_") else "y"


def unit_parts(cut):
    """The instances of a unit cut, as (path under the cut's signal, module)."""
    return [part.split(":") if ":" in part else ["", part] for part in cut["module"].split("+")]


def module_ports(name, direction):
    """Ports of one direction of an RTL module, from its port list."""
    text = (ROOT / "rtl" / f"{name}.v").read_text()
    return re.findall(rf"^\s*{direction}\s+wire\s+(?:\[[^\]]*\]\s*)?(\w+)", text, re.M)


def check_cone(netlist, sender, cuts, proved):
    """Follows every bit of the sender's port outputs back to the inputs. Returns the
    receiver's inputs reached (with one path each), and the cuts reached."""
    module = json.load(open(netlist))["modules"]["ipn_top"]
    deps = bit_graph(module)
    nets = module["netnames"]
    def bits_of(name):
        return [b for b in nets[name]["bits"] if isinstance(b, int)] if name in nets else []

    stop = {}
    jump = {}
    problems = []
    for cut in cuts:
        where = expand(cut["signal"], sender)
        proof = expand(cut["proof"], sender)
        if cut["kind"] != "open" and proof not in proved:
            problems.append(f"{where}: no proof named {proof} in the proof table")
        if cut["kind"] == "value":
            # Already a constant in the netlist, which substitute_values checked
            continue
        if cut["module"] != "-":
            # The proof covers these outputs, given the inputs of its units that are not
            # free. A unit is an instance under the cut's signal (module column: path:module,
            # joined by +), or the signal itself.
            units = unit_parts(cut)
            prefix = where + "."

            def path(name):
                return prefix + name

            free_names = {path(port) for port in cut["free"].split(",")}
            free = {b for name in free_names for b in bits_of(name)}
            inside = set()
            for unit, kind_ in units:
                for port in module_ports(kind_, "output"):
                    inside.update(bits_of(path(f"{unit}.{port}" if unit else port)))
            inputs = set()
            for unit, kind_ in units:
                for port in module_ports(kind_, "input"):
                    name = path(f"{unit}.{port}" if unit else port)
                    # A free input that nothing reads may be gone after flattening
                    if name not in nets and name not in free_names:
                        problems.append(f"{name}: a unit's input is not in the netlist")
                    inputs.update(b for b in bits_of(name) if b not in free and b not in inside)
            covered = 0
            for port in cut["outputs"].split(","):
                for b in bits_of(path(port)):
                    jump[b] = (inputs, (cut["kind"], proof))
                    covered += 1
            if not covered:
                problems.append(f"{where}: none of its outputs is in the netlist")
        else:
            found = bits_of(where)
            if not found and where not in nets:
                problems.append(f"{where}: not in the netlist")
            for b in found:
                stop[b] = (cut["kind"], where, proof)

    ports = module["ports"]
    inputs = {b: name for name, port in ports.items() if port["direction"] == "input"
              for b in port["bits"] if isinstance(b, int)}
    start = [b for name, port in ports.items() if port["direction"] == "output" and
             port_side(name, sender) == "x" for b in port["bits"] if isinstance(b, int)]
    came_from = {b: None for b in start}
    queue = collections.deque(start)
    reached = collections.Counter()
    units = collections.Counter()
    while queue:
        b = queue.popleft()
        if b in stop:
            reached[stop[b]] += 1
            continue
        if b in jump:
            sources, label = jump[b]
            units[label] += 1
        else:
            sources = deps.get(b, ())
        for source in sources:
            if isinstance(source, int) and source not in came_from:
                came_from[source] = b
                queue.append(source)

    names_of = {}
    for name, net in nets.items():
        for b in net["bits"]:
            if isinstance(b, int) and (b not in names_of or
                                       name.count("$") < names_of[b].count("$")):
                names_of[b] = name
    leaks = {}
    for b in came_from:
        name = inputs.get(b)
        if name and port_side(name, sender) == "y" and name not in leaks:
            path = []
            while b is not None:
                label = names_of.get(b, "?")
                if not label.startswith("$") and (not path or path[-1] != label):
                    path.append(label)
                b = came_from[b]
            leaks[name] = " <- ".join(reversed(path))
    return leaks, reached, units, problems


def run_cone(args):
    missing = missing_tools([])
    if missing:
        print(f"error: not installed: {', '.join(missing)}", file=sys.stderr)
        return 1
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    cuts = read_table(args.cuts)
    for cut in cuts:
        if cut["kind"] not in ("unit", "const", "value", "open"):
            sys.exit(f"error: {cut['signal']}: no cut kind {cut['kind']}")
        if cut["kind"] == "value" and (cut["module"] != "-" or cut["outputs"] in ("", "-")):
            sys.exit(f"error: {cut['signal']}: a value cut names no module and gives its value")
    proved = {row["name"] for row in read_table(args.proofs)}
    netlists, seconds = cone_netlists(args, out, cuts)
    if netlists is None:
        print(f"cone: ERROR, the netlists were not written (logs in {out})")
        return 1
    print(f"netlists written in {seconds:.0f} s")
    failed = 0
    report = []
    for (sender, epoch), path in sorted(netlists.items()):
        leaks, reached, units, problems = check_cone(path, sender, cuts, proved)
        print(f"sender {sender}, live epoch {epoch}: "
              f"{'PASS' if not leaks and not problems else 'FAIL'}")
        for problem in problems:
            print(f"  cut table: {problem}")
        for (kind_, proof), count in sorted(units.items()):
            label = "unit" if kind_ == "unit" else f"{kind_} unit"
            print(f"  {label} {proof}: {count} output bits")
        for cut in cuts:
            if cut["kind"] == "value":
                print(f"  value cut {expand(cut['signal'], sender)} = {cut['outputs']} "
                      f"({expand(cut['proof'], sender)})")
        for (kind_, where, proof), count in sorted(reached.items()):
            print(f"  {kind_} cut {where} ({proof}): {count} bits")
        for (kind_, where, proof), count in sorted(reached.items()):
            report.append(f"{sender}\t{epoch}\t{kind_}\t{where}\t{proof}\t{count}\n")
        for (kind_, proof), count in sorted(units.items()):
            report.append(f"{sender}\t{epoch}\t{kind_}\t(unit)\t{proof}\t{count}\n")
        for name, path_text in sorted(leaks.items()):
            print(f"  RECEIVER INPUT {name} reaches the sender: {path_text}")
        failed += bool(leaks or problems)
    (out / "cone.tsv").write_text("sender\tepoch\tkind\tsignal\tproof\tbits\n" + "".join(report))
    print(f"{4 - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


# ----------------------------------------------------------------------
# Bounded two-copy proof of the bridge

ISO_HARNESS = FORMAL / "ipn_iso_harness.sv"


def iso_job(args, sender, mode, skip):
    defines = " ".join(f"-D IPN_{name}={value}" for name, value in pairs(args.sizes))
    params = " ".join(f"-G {name}={value}" for name, value in pairs(args.params))
    side = SENDERS.index(sender)
    return (
        f"[options]\nmode {'cover' if mode == 'reach' else 'bmc'}\n"
        f"depth {args.reach_depth if mode == 'reach' else args.depth}\n"
        f"{f'skip {skip}' if skip else ''}\nmulticlock off\n\n"
        f"[engines]\n{args.reach_engine if mode == 'reach' else args.engine}\n\n"
        f"[script]\nread_slang {defines} -I {ROOT / 'rtl'} --top ipn_iso_harness "
        f"-G SENDER={side} {params} {' '.join(rtl_files() + [str(ISO_HARNESS)])}\n"
        "prep -top ipn_iso_harness\nflatten\nsetundef -undriven -zero -init -params\n"
        "opt_clean\n"
    )


def harness_fields(type_name):
    """Fields of a struct of the isolation harness, as (name, msb, lsb), and its width."""
    defines = {}
    for line in (ROOT / "rtl" / "ipn_defs.vh").read_text().splitlines():
        match = re.match(r"`define\s+(\w+)\s+(\d+)\s*$", line)
        if match:
            defines[match.group(1)] = int(match.group(2))
    structs = {}
    for body, name in re.findall(r"typedef struct packed \{(.*?)\}\s*(\w+);",
                                 ISO_HARNESS.read_text(), re.S):
        structs[name] = [line.strip().rstrip(";") for line in body.strip().splitlines()]

    def layout(name, prefix):
        entries = []
        for line in structs[name]:
            words = line.split()
            if words[0] in structs:
                entries += layout(words[0], f"{prefix}{words[-1]}.")
                continue
            match = re.search(r"\[(.+):0\]", line)
            width = 1
            if match:
                expr = re.sub(r"`(\w+)", lambda m: str(defines[m.group(1)]), match.group(1))
                width = eval(expr, {"__builtins__": {}}) + 1
            entries.append((f"{prefix}{words[-1]}", width))
        return entries

    entries = layout(type_name, "")
    total = sum(width for _, width in entries)
    fields = []
    msb = total - 1
    for name, width in entries:
        fields.append((name, msb, msb - width + 1))
        msb -= width
    return fields, total


def trace_steps(path, wanted):
    """Values of the wanted top-level signals at each rising clock edge of a trace."""
    codes = {}
    scope = []
    values = {}
    frames = []
    with open(path) as vcd:
        for line in vcd:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scope.append(words[2])
            elif words[0] == "$upscope":
                scope.pop()
            elif words[0] == "$var" and len(scope) == 1 and words[4] in wanted:
                codes.setdefault(words[3], []).append(words[4])
            elif words[0] == "$enddefinitions":
                break
        for line in vcd:
            line = line.strip()
            if not line:
                continue
            if line[0] == "#":
                frames.append(dict(values))
            elif line[0] == "b":
                value, code = line[1:].split()
                for name in codes.get(code, []):
                    values[name] = value
            elif line[0] in "01xz":
                for name in codes.get(line[1:], []):
                    values[name] = line[0]
    frames.append(dict(values))
    return [frame for frame in frames[1:] if frame.get("clk") == "1"]


def trace_differences(path):
    """Per step from the live one: the receiver inputs and sender outputs that differ."""
    port_in, in_total = harness_fields("port_in_t")
    port_out, out_total = harness_fields("port_out_t")
    steps = trace_steps(path, {"mode_live_a", "y_a", "y_b", "x_out_a", "x_out_b", "clk"})
    live = next((n for n, s in enumerate(steps) if s.get("mode_live_a") == "1"), None)
    if live is None:
        return ["the one-way mode is never live in this trace"]

    def field(value, msb, lsb, total):
        bits = value.rjust(total, "0")
        return bits[total - 1 - msb:total - lsb]

    def show(bits):
        if len(bits) > 16:
            return f"{len(bits)} bits"
        return f"{int(bits, 2):#x}" if set(bits) <= {"0", "1"} else bits

    lines = [f"mode live from step {live}, trace ends at step {len(steps) - 1}"]
    for step in range(live, len(steps)):
        sample = steps[step]
        notes = []
        for (group, fields, total, label) in (("y", port_in, in_total, "Y input"),
                                              ("x_out", port_out, out_total, "X OUTPUT")):
            for name, msb, lsb in fields:
                a = field(sample.get(f"{group}_a", "0"), msb, lsb, total)
                b = field(sample.get(f"{group}_b", "0"), msb, lsb, total)
                if a != b:
                    notes.append(f"  {label} {name}: A {show(a)}, B {show(b)}")
        if notes:
            lines.append(f"step {step}")
            lines += notes
    return lines


def run_sender(args, sender):
    out = pathlib.Path(args.out).resolve()
    lines = []
    skip = args.skip
    if skip is None:
        job = out / f"{args.name}_{sender}_reach"
        status, seconds = run_sby(iso_job(args, sender, "reach", None), job, args.timeout)
        text = job.with_suffix(".log").read_text(errors="replace")
        # btormc counts bounds from one, the traces count steps from zero
        reached = re.search(r"reached cover statement .* step (\d+)", text)
        bound = re.search(r"property 0 reachable at bound k = (\d+)", text)
        lines.append(f"{sender} reach: {status} in {seconds:.0f} s, log {job}.log")
        if status != "PASS" or not (reached or bound):
            lines.append("  the one-way mode was not reached, so nothing was checked")
            print("\n".join(lines), flush=True)
            return False
        skip = int(reached.group(1)) if reached else int(bound.group(1)) - 1
        lines.append(f"  one-way mode first live at step {skip}")

    job = out / f"{args.name}_{sender}_bmc"
    status, seconds = run_sby(iso_job(args, sender, "bmc", skip), job, args.timeout)
    text = job.with_suffix(".log").read_text(errors="replace")
    lines.append(f"{sender} bmc: {status} in {seconds:.0f} s, depth {args.depth}, "
                 f"checked from step {skip}, log {job}.log")
    failed = re.search(r"Checking assertions in step (\d+)\.\.[^\n]*\n(?:[^\n]*waiting[^\n]*\n)*"
                       r"[^\n]*BMC failed", text)
    if failed:
        lines.append(f"  assertion failed at step {failed.group(1)}")
    for trace in re.finditer(r"counterexample trace[^:]*: (\S+\.vcd)", text):
        path = pathlib.Path(trace.group(1))
        if not path.is_absolute():
            path = next((base / path for base in (pathlib.Path.cwd(), out, job.parent)
                         if (base / path).is_file()), path)
        lines.append(f"  trace {path}")
        lines += ["  " + line for line in trace_differences(path)[:args.trace_lines]]
    if status == "PASS":
        lines.append(f"  no difference on the sender's port up to step {args.depth - 1}")
    print("\n".join(lines), flush=True)
    # Time-outs, errors and undecided runs are failures
    return status == "PASS"


def run_iso(args):
    missing = missing_tools([args.engine, args.reach_engine])
    if missing:
        print(f"error: not installed: {', '.join(missing)}", file=sys.stderr)
        return 1
    pathlib.Path(args.out).mkdir(parents=True, exist_ok=True)
    senders = [sender.strip() for sender in args.senders.split(",") if sender.strip()]
    for sender in senders:
        if sender not in SENDERS:
            sys.exit(f"error: no sender named {sender}")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda sender: run_sender(args, sender), senders))
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)

    for name in ("units", "mutants"):
        command = commands.add_parser(name)
        command.add_argument("--proofs", default=str(FORMAL / "proofs.tsv"))
        command.add_argument("--mutants", default=str(FORMAL / "mutants.tsv"))
        command.add_argument("--only", default="", help="comma separated proof names")
        command.add_argument("--jobs", type=int, default=3)
        command.add_argument("--timeout", type=int, default=900)
        command.add_argument("--out", default=str(ROOT / "build" / "formal" / name))

    cone = commands.add_parser("cone")
    cone.add_argument("--cuts", default=str(FORMAL / "iso_cuts.tsv"))
    cone.add_argument("--proofs", default=str(FORMAL / "proofs.tsv"))
    cone.add_argument("--sizes", default="", help="size defines, NAME=VALUE without IPN_")
    cone.add_argument("--rtl", default="", help="a copy of rtl/ to check instead")
    cone.add_argument("--jobs", type=int, default=3)
    cone.add_argument("--timeout", type=int, default=900)
    cone.add_argument("--out", default=str(ROOT / "build" / "formal" / "cone"))

    iso = commands.add_parser("iso")
    iso.add_argument("--senders", default="host", help="host, secure or both, comma separated")
    iso.add_argument("--depth", type=int, default=68, help="BMC depth in cycles")
    iso.add_argument("--reach-depth", type=int, default=70,
                     help="depth of the search for the live mode")
    iso.add_argument("--skip", type=int, default=None,
                     help="check from this step on, without the search for the live mode")
    iso.add_argument("--sizes", default="", help="size defines, NAME=VALUE without IPN_")
    iso.add_argument("--params", default="", help="harness parameters, NAME=VALUE")
    iso.add_argument("--engine", default="smtbmc bitwuzla", help="engine of the bounded proof")
    iso.add_argument("--reach-engine", default="btor btormc",
                     help="engine of the search for the live mode")
    iso.add_argument("--name", default="iso", help="prefix of the work folders")
    iso.add_argument("--out", default=str(ROOT / "build" / "formal"))
    iso.add_argument("--jobs", type=int, default=2)
    iso.add_argument("--timeout", type=int, default=1800, help="seconds per job")
    iso.add_argument("--trace-lines", type=int, default=40,
                     help="lines of a counterexample's differences to print")

    args = parser.parse_args()
    if args.command == "units":
        return run_units(args)
    if args.command == "mutants":
        return run_units(args, args.mutants)
    if args.command == "cone":
        return run_cone(args)
    return run_iso(args)


if __name__ == "__main__":
    sys.exit(main())
