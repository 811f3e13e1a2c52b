#!/usr/bin/env python3
"""Run the test lists against the shared simulation binary and summarise."""

import argparse
import concurrent.futures
import glob
import hashlib
import json
import os
import re
import shlex
import subprocess
import sys
import time
import zlib

REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
MODEL = os.path.join(REPO, "dv", "model")
CASES = os.path.join(REPO, "dv", "tests", "cases")
IMPORT = re.compile(r"^\s*(?:from\s+(\w+)\s+import|import\s+(\w+))", re.MULTILINE)


def read_lists(paths):
    tests = []
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                fields = [field.strip() for field in line.split("|")]
                if len(fields) not in (3, 4) or not fields[0]:
                    raise SystemExit(f"{path}:{number}: expected 'name | generator | plusargs"
                                     f" [| check]'")
                tests.append({"name": fields[0], "gen": fields[1], "args": fields[2],
                              "check": fields[3] if len(fields) == 4 else "", "list": path})
    names = [test["name"] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        raise SystemExit(f"duplicate test names: {', '.join(duplicates)}")
    return tests


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    known[name] = reason.strip()
    return known


def run_step(command, log, timeout, cwd=REPO):
    start = time.time()
    try:
        result = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout, check=False)
        output = result.stdout.decode("utf-8", "replace")
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode("utf-8", "replace")
        output += f"\nwall-clock time-out after {timeout} s\n"
        code = None
    with open(log, "a", encoding="utf-8") as handle:
        handle.write(f"$ {' '.join(command)}\n{output}\n")
    return code, output, time.time() - start


def verdict(code, output):
    if code is None:
        return "time-out"
    lines = output.splitlines()
    failed = [line for line in lines if "TEST FAILED" in line]
    if failed:
        return failed[0].strip()
    errors = [line for line in lines if "%Error" in line or "Assertion failed" in line]
    if errors:
        return errors[0].strip()
    if code != 0:
        return f"exit code {code}"
    if not any("TEST PASSED" in line for line in lines):
        return "no TEST PASSED line"
    return None


def run_test(test, sim, out_root, timeout, seed, coverage=False):
    out = os.path.join(out_root, test["name"])
    os.makedirs(out, exist_ok=True)
    log = os.path.join(out, "run.log")
    data = os.path.join(out, "coverage.dat")
    for stale in (log, data):
        if os.path.exists(stale):
            os.remove(stale)
    elapsed = 0.0
    if test["gen"] not in ("", "-"):
        command = shlex.split(test["gen"].replace("{out}", out))
        code, output, spent = run_step(command, log, timeout)
        elapsed += spent
        if code != 0:
            tail = output.strip().splitlines()[-1:] or ["no output"]
            return test, f"generator failed: {tail[0]}", elapsed
    plusargs = shlex.split(test["args"].replace("{out}", out))
    command = [sim] + plusargs + [f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    if coverage:
        command.append(f"+verilator+coverage+file+{data}")
    code, output, spent = run_step(command, log, timeout)
    elapsed += spent
    problem = verdict(code, output)

    # A check step reads what the simulation left in the test's folder
    if problem is None and test["check"]:
        command = shlex.split(test["check"].replace("{out}", out))
        code, output, spent = run_step(command, log, timeout)
        elapsed += spent
        if code != 0:
            tail = output.strip().splitlines()[-1:] or ["no output"]
            problem = f"check failed: {tail[0]}" if code is not None else "check time-out"
    return test, problem, elapsed


def file_digest(path):
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def list_digests(lists):
    return {os.path.relpath(os.path.abspath(path), REPO): file_digest(path) for path in lists}


def folder_files(folder, suffix=""):
    found = []
    for root, folders, names in os.walk(folder):
        folders[:] = [name for name in folders if name != "__pycache__"]
        found += [os.path.join(root, name) for name in names if name.endswith(suffix)]
    return found


def generator_files(tests):
    """Files named on the generator and check commands of the tests, the
    modules of their own folder that those scripts import, and the scene
    parameters in dv/tests/cases, which some generators read unnamed."""
    pending = []
    for test in tests:
        for command in (test["gen"], test["check"]):
            if command in ("", "-"):
                continue
            for token in shlex.split(command):
                path = os.path.normpath(os.path.join(REPO, token))
                if "{" not in token and path.startswith(REPO + os.sep) and os.path.isfile(path):
                    pending.append(path)
    found = set(folder_files(CASES))
    while pending:
        path = pending.pop()
        if path in found:
            continue
        found.add(path)
        if path.endswith(".py"):
            with open(path, encoding="utf-8") as handle:
                text = handle.read()
            for match in IMPORT.finditer(text):
                name = match.group(1) or match.group(2)
                module = os.path.join(os.path.dirname(path), name + ".py")
                if os.path.isfile(module):
                    pending.append(module)
    return sorted(found)


def source_digests(tests):
    """Digests of what the expected values come from: every module of the
    reference model and what the tests' generators run and read."""
    return {"model": list_digests(folder_files(MODEL, ".py")),
            "generators": list_digests(generator_files(tests))}


def write_stamp(path, sim, lists, sources, results, unexpected, coverage, out_root):
    """Record what a finished run used and left, for a later step that reuses its data."""
    data = {}
    if coverage:
        for name, _, _ in results:
            file = os.path.join(out_root, name, "coverage.dat")
            if name != "model-selfcheck" and os.path.exists(file):
                data[name] = file_digest(file)
    stamp = {
        "sim": file_digest(sim),
        "lists": list_digests(lists),
        "model": sources["model"],
        "generators": sources["generators"],
        "tests": sorted(name for name, _, _ in results if name != "model-selfcheck"),
        "unexpected_failures": sorted(unexpected),
        "coverage": data,
    }
    temporary = path + ".tmp"
    with open(temporary, "w", encoding="utf-8") as handle:
        json.dump(stamp, handle, indent=1, sort_keys=True)
    os.replace(temporary, path)


def run_pytest(path, out_root, timeout):
    os.makedirs(out_root, exist_ok=True)
    log = os.path.join(out_root, "pytest.log")
    if os.path.exists(log):
        os.remove(log)
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", path]
    code, output, spent = run_step(command, log, timeout)
    if code is None:
        return "time-out", spent
    if code != 0:
        lines = output.strip().splitlines()
        return (lines[-1] if lines else f"exit code {code}"), spent
    return None, spent


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--list", action="append")
    parser.add_argument("--pytest")
    parser.add_argument("--only")
    parser.add_argument("--coverage", action="store_true",
                        help="each test writes coverage.dat into its own folder")
    parser.add_argument("--stamp", help="file that records the binary, the lists and the data"
                        " of a whole run, written when the run ends")
    parser.add_argument("--known", default=os.path.join(REPO, "dv", "tests", "known_failures.txt"))
    args = parser.parse_args()

    lists = args.list or sorted(glob.glob(os.path.join(REPO, "dv", "tests", "*.tests")))
    tests = read_lists(lists)
    if args.only:
        tests = [test for test in tests if args.only in test["name"]]
    known = read_known(args.known)
    sim = os.path.abspath(args.sim)
    out_root = os.path.abspath(args.out)
    if not os.access(sim, os.X_OK):
        raise SystemExit(f"simulation binary {sim} is missing")
    if not tests and not args.pytest:
        raise SystemExit("no tests selected")

    # An old stamp goes first, so an interrupted or partial run leaves none.
    # The model and generators are hashed before any test runs, so a change
    # made while the list runs also shows in the report's check.
    if args.stamp and os.path.exists(args.stamp):
        os.remove(args.stamp)
    sources = source_digests(tests) if args.stamp and not args.only else None

    results = []
    if args.pytest:
        problem, spent = run_pytest(args.pytest, out_root, args.timeout)
        results.append(("model-selfcheck", problem, spent))

    # The simulator seed follows the test name, so adding tests moves no other seed
    seeds = {test["name"]: 1 + zlib.crc32(test["name"].encode()) % ((1 << 30) - 1) for test in tests}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, test, sim, out_root, args.timeout, seeds[test["name"]],
                               args.coverage)
                   for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, problem, spent = future.result()
            results.append((test["name"], problem, spent))
            state = "PASS" if problem is None else ("KNOWN" if test["name"] in known else "FAIL")
            print(f"{state:5} {test['name']} ({spent:.0f} s){'' if problem is None else ': ' + problem}",
                  flush=True)

    passed = [name for name, problem, _ in results if problem is None]
    failed = [name for name, problem, _ in results if problem is not None]
    unexpected = [name for name in failed if name not in known]
    fixed = [name for name in passed if name in known]
    if results and results[0][0] == "model-selfcheck":
        name, problem, spent = results[0]
        print(f"{'PASS' if problem is None else 'FAIL':5} {name} ({spent:.0f} s)"
              f"{'' if problem is None else ': ' + problem}")
    for name in fixed:
        print(f"note: {name} is listed as a known failure but passed")
    print(f"known failures: {len(failed) - len(unexpected)}, unexpected failures: {len(unexpected)}")
    print(f"tests: {len(passed)} passed, {len(failed)} failed")
    if args.stamp and not args.only:
        write_stamp(args.stamp, sim, lists, sources, results, unexpected, args.coverage, out_root)
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
