#!/usr/bin/env python3
"""Reset miter of a mutated module against the original, checked with SymbiYosys."""

import hashlib
import json
import os
import re
import shutil
import sys
import threading
import time

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(REPO, "dv"))
import process_session  # noqa: E402

EQUIV = os.path.join(REPO, "dv", "mutants", "equiv")
PROOFS = os.path.join(EQUIV, "proofs.tsv")
PROOF_COLUMNS = ["id", "context", "mode", "engine", "depth", "timeout", "invariants", "unequal"]
RTL_LIST = "rtl/cnk_top.f"
CLOCK = "i_clk"
RESET = "i_rst_n"
SUFFIX = "_mutant"

# Views of the engine that only synthesis reads, for rows proved by elaboration:
# the defines and the sources added to the product's file list
ELAB_VIEWS = {
    "macros": (["SYNTHESIS", "CNK_RAM_MACROS"],
               ["rtl/common/cnk_ram_tiles.sv", "rtl/common/cnk_ram_2p_tiles.sv", "syn/fakeram7_bb.sv"]),
}
elab_lock = threading.Lock()
elab_original = {}


def read_proofs(path=PROOFS):
    """Row id to its proof settings."""
    proofs = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if fields == PROOF_COLUMNS:
                continue
            if len(fields) != len(PROOF_COLUMNS):
                raise SystemExit(f"{path}: unparsed line: {line.rstrip()}")
            proof = dict(zip(PROOF_COLUMNS, fields))
            proof["context"] = proof["context"].split(",")
            proof["invariants"] = "" if proof["invariants"] == "-" else proof["invariants"]
            proof["unequal"] = [] if proof["unequal"] == "-" else proof["unequal"].split(",")
            proofs[proof["id"]] = proof
    return proofs


def rtl_files(tree):
    """Every source of the product in read order, with absolute paths."""
    files = []

    def walk(listing):
        with open(os.path.join(tree, listing), encoding="utf-8") as handle:
            for line in handle:
                line = line.strip()
                if not line or line.startswith("//"):
                    continue
                if line.startswith("-f "):
                    walk(line[3:].strip())
                else:
                    files.append(os.path.join(tree, line))

    walk(RTL_LIST)
    return files


def module_file(name):
    """The file that declares a module, in the product or in the proof folder."""
    pattern = re.compile(rf"^\s*module\s+{re.escape(name)}\b", re.MULTILINE)
    for root in (os.path.join(REPO, "rtl"), EQUIV):
        for folder, _, names in os.walk(root):
            for file_name in sorted(names):
                if file_name.endswith(".sv"):
                    path = os.path.join(folder, file_name)
                    with open(path, encoding="utf-8") as handle:
                        if pattern.search(handle.read()):
                            return path
    raise SystemExit(f"no file declares module {name}")


def mutant_copies(row, number, context, folder):
    """Renamed copies of the mutated module and of each module above it in the context."""
    copies = []
    child = None
    for level, name in enumerate(context):
        path = os.path.join(REPO, row["file"]) if level == 0 else module_file(name)
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        if level == 0:
            old = lines[number - 1]
            indent = old[:len(old) - len(old.lstrip())]
            lines[number - 1] = indent + row["new"]
        text = "\n".join(lines)
        text, renamed = re.subn(rf"^(\s*module\s+){re.escape(name)}\b", rf"\g<1>{name}{SUFFIX}",
                                text, flags=re.MULTILINE)
        if renamed != 1:
            raise SystemExit(f"{path}: module {name} not found once")
        if child is not None:
            text, placed = re.subn(rf"^(\s*){re.escape(child)}(\s+(#|\w))", rf"\g<1>{child}{SUFFIX}\2",
                                   text, flags=re.MULTILINE)
            if placed == 0:
                raise SystemExit(f"{path}: no instance of {child}")
        copy = os.path.join(folder, f"{name}{SUFFIX}.sv")
        with open(copy, "w", encoding="utf-8") as handle:
            handle.write(text)
        copies.append(copy)
        child = name
    return copies


def yosys(script, folder, name, timeout):
    log = os.path.join(folder, f"{name}.log")
    command = ["yosys", "-q", "-l", log, "-p", script]
    with open(os.path.join(folder, f"{name}.out"), "w", encoding="utf-8") as output:
        returncode = process_session.run(command, output, timeout, cwd=folder)
    if returncode is None:
        raise RuntimeError(f"yosys {name} time-out after {timeout} s")
    if returncode != 0:
        raise RuntimeError(f"yosys {name} failed, see {name}.log")


def context_ports_and_state(top, sources, folder, timeout):
    """Ports of the context module and the hierarchical names of its storage."""
    ports_json = os.path.join(folder, "ports.json")
    state_list = os.path.join(folder, "state.txt")
    read = f"read_slang -D SYNTHESIS --top {top} " + " ".join(sources)
    yosys(f"{read}; hierarchy -top {top}; write_json -compat-int {ports_json}; "
          f"proc; flatten; memory_collect; "
          f"tee -q -o {state_list} select -list t:*ff* %x:+[Q] t:*ff* %d t:$mem_v2 %u",
          folder, "context", timeout)
    with open(ports_json, encoding="utf-8") as handle:
        module = json.load(handle)["modules"][top]
    ports = [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]
    state = set()
    with open(state_list, encoding="utf-8") as handle:
        for line in handle:
            name = line.strip().split("/", 1)[-1]
            if name and "$" not in name and not name.startswith("\\"):
                state.add(name)
    return ports, sorted(state)


def read_invariants(name):
    """Expressions of an invariant file, one per line, over u_original and u_mutant."""
    if not name:
        return []
    expressions = []
    with open(os.path.join(EQUIV, name), encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("//"):
                expressions.append(line)
    if not expressions:
        raise RuntimeError(f"{name} holds no invariant")
    return expressions


def write_miter(top, ports, state, unequal, path, invariants=()):
    """Both copies on the same free inputs, reset in the first cycle, outputs compared after it.

    Both copies start from the same arbitrary state. Every register other than
    the mutated one is also asserted equal, which is what lets induction close.
    These equalities hold trivially in the first cycle, where the state is
    assumed equal, so they are not placed under the first-cycle test. The
    induction hypothesis then states them outright and the solver can
    substitute one copy's registers for the other's (the multipliers of the
    descriptor check are not solved twice). The registers named in unequal
    (the mutated one and any that it feeds without reaching an output) are left
    out of the equalities. The row's invariants cover them instead and are
    asserted from the cycle after reset, so sby proves them in the same run.
    """
    inputs = [(name, width) for name, direction, width in ports if direction == "input"]
    outputs = [(name, width) for name, direction, width in ports if direction == "output"]
    if not any(name == CLOCK for name, _ in inputs) or not any(name == RESET for name, _ in inputs):
        raise RuntimeError(f"{top} has no {CLOCK} or {RESET} input")
    text = [f"// Generated by dv/mutants/prove.py: reset miter of {top}", f"module {top}_miter ("]
    text.append(",\n".join(f"    input logic [{width - 1}:0] {name}" for name, width in inputs))
    text.append(");")
    for name, width in outputs:
        text.append(f"  logic [{width - 1}:0] original_{name};")
        text.append(f"  logic [{width - 1}:0] mutant_{name};")
    for kind, module in (("original", top), ("mutant", top + SUFFIX)):
        connections = [f"      .{name}({name})" for name, _ in inputs]
        connections += [f"      .{name}({kind}_{name})" for name, _ in outputs]
        text.append(f"  {module} u_{kind} (")
        text.append(",\n".join(connections))
        text.append("  );")
    text.append("  logic first_cycle = 1'b1;")
    text.append(f"  always_ff @(posedge {CLOCK}) first_cycle <= 1'b0;")
    text.append("  always_comb begin")
    text.append("    if (first_cycle) begin")
    text.append(f"      assume (!{RESET});")
    for name in state:
        text.append(f"      assume (u_original.{name} == u_mutant.{name});")
    text.append("    end else begin")
    for name, _ in outputs:
        text.append(f"      assert (original_{name} == mutant_{name});")
    for expression in invariants:
        text.append(f"      assert ({expression});")
    text.append("    end")
    for name in state:
        if name not in unequal and name.split(".")[-1] not in unequal:
            text.append(f"    assert (u_original.{name} == u_mutant.{name});")
    text.append("  end")
    text.append("endmodule")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(text) + "\n")


def elaborate(top, sources, view, folder, name, timeout):
    """Digest of the elaborated design, every module with its hierarchy kept, and its module names."""
    defines, _ = ELAB_VIEWS[view]
    rtlil = os.path.join(folder, f"{name}.il")
    read = "read_slang --keep-hierarchy " + " ".join(f"-D {define}" for define in defines)
    yosys(f"{read} --top {top} " + " ".join(sources) + f"; hierarchy -top {top}; write_rtlil {rtlil}",
          folder, name, timeout)
    digest = hashlib.sha256()
    modules = {}
    current = None
    with open(rtlil, encoding="utf-8") as handle:
        for line in handle:
            stripped = line.strip()
            # Source positions differ on the mutated line only, so they are left out
            if stripped.startswith("attribute \\src") or stripped.startswith("autoidx"):
                continue
            if stripped.startswith("module "):
                current = stripped.split()[1]
                modules[current] = hashlib.sha256()
            if current is not None:
                modules[current].update(stripped.encode())
            digest.update(stripped.encode())
    os.unlink(rtlil)
    return digest.hexdigest(), {module: value.hexdigest() for module, value in modules.items()}


def prove_elaboration(row, number, proof, folder, start):
    """The mutated line sits in code that only synthesis reads. The row is
    equivalent when the engine, elaborated in that view with and without the
    fault, gives the same netlist, module by module."""
    view = proof["engine"]
    if view not in ELAB_VIEWS:
        return "error", f"unknown elaboration view '{view}'", 0.0
    top = proof["context"][-1]
    timeout = int(proof["timeout"])
    _, extra = ELAB_VIEWS[view]
    sources = rtl_files(REPO) + [os.path.join(REPO, path) for path in extra]
    mutated = os.path.join(REPO, row["file"])
    if mutated not in sources:
        return "error", f"{row['file']} is not read in the {view} view", time.time() - start
    with open(mutated, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    old = lines[number - 1]
    lines[number - 1] = old[:len(old) - len(old.lstrip())] + row["new"]
    copy = os.path.join(folder, os.path.basename(mutated))
    with open(copy, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    try:
        with elab_lock:
            if (top, view) not in elab_original:
                base = os.path.join(os.path.dirname(folder), f"elab_{view}")
                os.makedirs(base, exist_ok=True)
                elab_original[(top, view)] = elaborate(top, sources, view, base, "original", timeout)
        digest, modules = elab_original[(top, view)]
        mutant_sources = [copy if path == mutated else path for path in sources]
        mutant_digest, mutant_modules = elaborate(top, mutant_sources, view, folder, "mutant", timeout)
    except (RuntimeError, OSError) as error:
        return "error", f"elaboration: {error}", time.time() - start
    spent = time.time() - start
    if mutant_digest == digest:
        return "equivalent", f"same netlist of {len(modules)} modules in the {view} view ({spent:.0f} s)", spent
    changed = sorted(name for name in set(modules) | set(mutant_modules)
                     if modules.get(name) != mutant_modules.get(name))
    return "not equivalent", f"{len(changed)} modules differ in the {view} view, first {changed[0]}", spent


def prove(row, number, proof, folder, sby_timeout=None):
    """Run the row's proof; returns (verdict, detail, seconds).

    The verdict is 'equivalent' only when sby reports PASS. A counterexample
    gives 'not equivalent', a time-out of sby 'undecided', and anything else
    is an error. sby_timeout replaces the row's time limit for the sby run.
    """
    start = time.time()
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for tool in ("yosys", "sby"):
        if not shutil.which(tool):
            return "error", f"missing tool: {tool}", 0.0
    if proof["mode"] == "elab":
        return prove_elaboration(row, number, proof, folder, start)
    timeout = int(proof["timeout"])
    context = proof["context"]
    top = context[-1]
    try:
        copies = mutant_copies(row, number, context, folder)
        extra = [module_file(name) for name in context if module_file(name).startswith(EQUIV)]
        sources = rtl_files(REPO) + extra
        ports, state = context_ports_and_state(top, sources, folder, timeout)
        miter = os.path.join(folder, f"{top}_miter.sv")
        # The register that the mutated line assigns differs after reset; a
        # mutated continuous assignment names what it feeds in the unequal column
        target = re.match(r"^\s*(\w+)\s*(\[[^\]]*\]\s*)*<=", row["old"])
        unequal = list(proof["unequal"]) + ([target.group(1)] if target else [])
        if not unequal:
            raise RuntimeError(f"no register assigned in '{row['old']}' and none named as unequal")
        missing = [name for name in proof["unequal"] if name not in state]
        if missing:
            raise RuntimeError(f"unequal registers not in the design: {', '.join(missing)}")
        write_miter(top, ports, state, unequal, miter, read_invariants(proof["invariants"]))
    except (RuntimeError, SystemExit, OSError, KeyError) as error:
        return "error", f"miter: {error}", time.time() - start
    depth = f"depth {proof['depth']}\n" if proof["depth"] else ""
    config = os.path.join(folder, "miter.sby")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write(f"[options]\nmode {proof['mode']}\n{depth}\n[engines]\n{proof['engine']}\n\n"
                     f"[script]\nread_slang -D SYNTHESIS --top {top}_miter "
                     + " ".join(sources + copies + [miter]) + f"\nprep -top {top}_miter\n")
    log = os.path.join(folder, "sby.log")
    limit = timeout if sby_timeout is None else sby_timeout
    try:
        with open(log, "w", encoding="utf-8") as handle:
            returncode = process_session.run(["sby", "-f", config], handle, limit, cwd=folder)
    except (RuntimeError, OSError) as error:
        return "error", f"sby: {error}", time.time() - start
    if returncode is None:
        return "undecided", f"sby time-out after {limit} s, see sby.log", time.time() - start
    spent = time.time() - start
    with open(log, encoding="utf-8") as handle:
        output = handle.read()
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
    status = done[-1][0] if done else "no result"
    kind = f"{proof['mode']} {proof['engine']}" + (f" depth {proof['depth']}" if proof["depth"] else "")
    if status == "PASS" and returncode == 0:
        return "equivalent", f"sby PASS ({kind}, {spent:.0f} s)", spent
    if status == "FAIL":
        failed = re.findall(r"failed assertion .*? at .*?(\d+)\.\d+-\d+\.\d+(?: step (\d+))?", output)
        where = f", step {failed[0][1]}" if failed and failed[0][1] else ""
        return "not equivalent", f"sby FAIL, counterexample{where} ({kind})", spent
    return "error", f"sby {status} ({kind}), see sby.log", spent
