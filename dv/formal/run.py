#!/usr/bin/env python3
"""Run every SymbiYosys task of dv/formal and print the proof table."""

import argparse
import concurrent.futures
import os
import re
import shutil
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
import process_session  # noqa: E402

PROOFS = os.path.join(HERE, "proofs.tsv")
COLUMNS = ["name", "sby", "task", "timeout", "known"]


def read_proofs(path):
    proofs = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[:len(COLUMNS) - 1] == COLUMNS[:-1]:
                continue
            if len(fields) == len(COLUMNS) - 1:
                fields.append("")
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"{path}: unparsed line: {line.rstrip()}")
            proofs.append(dict(zip(COLUMNS, fields)))
    return proofs


def sby_option(path, task, key):
    """Value of an [options] key for one task, honouring 'task:' prefixes."""
    value = ""
    section = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
                continue
            if section != "[options]" or not line:
                continue
            match = re.match(r"^(?:(\w+):\s*)?(\w+)\s+(\S+)$", line)
            if not match:
                continue
            prefix, name, setting = match.groups()
            if name == key and (prefix is None or prefix == task):
                value = setting
    return value


def run_one(proof, build, sby_timeout=None):
    sby = os.path.join(HERE, proof["sby"])
    task = proof["task"]
    folder = os.path.join(build, proof["name"])
    if os.path.exists(folder):
        shutil.rmtree(folder)
    mode = sby_option(sby, task, "mode")
    depth = sby_option(sby, task, "depth")
    command = ["sby", "-f", "-d", folder, sby] + ([task] if task else [])
    start = time.time()
    log_path = folder + ".log"
    limit = int(proof["timeout"]) if sby_timeout is None else sby_timeout
    try:
        with open(log_path, "w", encoding="utf-8") as log:
            returncode = process_session.run(command, log, limit, cwd=HERE)
    except (RuntimeError, OSError) as error:
        return proof, mode, depth, "ERROR", time.time() - start, str(error)
    if returncode is None:
        return proof, mode, depth, "TIMEOUT", time.time() - start, f"undecided after {limit} s"
    spent = time.time() - start
    with open(log_path, encoding="utf-8") as handle:
        output = handle.read()
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
    status = done[-1][0] if done else "ERROR"
    detail = ""
    failed = re.findall(r"failed assertion (\S+) at .*?(?: step (\d+))?$", output, re.MULTILINE)
    if status == "FAIL" and failed:
        detail = failed[0][0] + (f" step {failed[0][1]}" if failed[0][1] else "")
    return proof, mode, depth, status, spent, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--only", help="run only the proofs whose name contains this")
    parser.add_argument("--sby-timeout", type=int,
                        help="time limit of every proof in seconds, instead of the one in"
                        " proofs.tsv")
    args = parser.parse_args()

    for tool in ("sby", "yosys", "yosys-smtbmc"):
        if not shutil.which(tool):
            print(f"formal: missing tool {tool}")
            return 1
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    proofs = read_proofs(PROOFS)
    if args.only:
        proofs = [proof for proof in proofs if args.only in proof["name"]]
    if not proofs:
        print("formal: no proof selected")
        return 1

    start = time.time()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, proof, build, args.sby_timeout) for proof in proofs]
        for future in concurrent.futures.as_completed(futures):
            proof, mode, depth, status, spent, detail = future.result()
            results[proof["name"]] = (proof, mode, depth, status, spent, detail)
            print(f"  {proof['name']}: {status} in {spent:.0f} s", flush=True)

    bad = 0
    known = 0
    print()
    print(f"{'proof':<24} {'mode':<6} {'depth':>5}  {'result':<8} {'time':>6}  note")
    for proof in proofs:
        _, mode, depth, status, spent, detail = results[proof["name"]]
        note = detail
        if proof["known"]:
            if status == "FAIL":
                known += 1
                note = f"known issue: {proof['known']}" + (f" ({detail})" if detail else "")
            elif status != "PASS":
                bad += 1
        elif status != "PASS":
            bad += 1
        kind = "full" if mode == "prove" else "bounded"
        print(f"{proof['name']:<24} {mode:<6} {depth:>5}  {status:<8} {spent:>5.0f}s  {kind}"
              + (f", {note}" if note else ""))
    print()
    print(f"formal: {len(proofs) - bad - known} passed, {known} known failures, {bad} failed, "
          f"wall {time.time() - start:.0f} s")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
