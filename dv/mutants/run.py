#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the tree, build its bench and run its test.

A row marked equivalent runs its reset miter proof (prove.py) instead of the test.
"""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import threading
import time

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(1, os.path.join(REPO, "dv"))
import draw  # noqa: E402
import prove  # noqa: E402
import process_session  # noqa: E402

# How far from its recorded number a row's line is looked for
SEARCH_WINDOW = 60
MAX_WAIVERS = 2
OUTCOMES = ("", "waived", "equivalent", "survivor")
COPY_FOLDERS = ["rtl", "dv", "sw"]
C_SOURCES = ["sw/cnk_driver.c", "dv/tb/cnk_dpi_hal.c", "dv/tb/cnk_sequences.c"]

# Mutant builds keep the product's Verilator options, but compile the slow
# (start-up) code without optimisation, and leave every C++ file on its own so
# that ccache can reuse the files a mutant does not change.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "--output-groups", "0",
    "-MAKEFLAGS", "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O1", "-LDFLAGS", "-lpthread",
]

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def test_benches():
    """Test name to its list line, from every list in dv/tests."""
    tests = {}
    for path in sorted(glob.glob(os.path.join(REPO, "dv", "tests", "*.tests"))):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                if not line.strip() or line.lstrip().startswith("#"):
                    continue
                fields = [field.strip() for field in line.split("|")]
                match = re.search(r"\+bench=(\w+)", fields[2]) if len(fields) == 3 else None
                if match:
                    tests[fields[0]] = {"line": line.rstrip("\n"), "bench": match.group(1)}
    return tests


def locate(row):
    """Line number of the row's old text near its recorded number, or None."""
    path = os.path.join(REPO, row["file"])
    if not os.path.exists(path):
        return None
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    recorded = int(row["line"])
    best = None
    for number in range(max(1, recorded - SEARCH_WINDOW), min(len(lines), recorded + SEARCH_WINDOW) + 1):
        if lines[number - 1].strip() == row["old"].strip():
            if best is None or abs(number - recorded) < abs(best - recorded):
                best = number
    return best


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    for folder in COPY_FOLDERS:
        shutil.copytree(os.path.join(REPO, folder), os.path.join(destination, folder),
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))


def apply(tree, row, number):
    path = os.path.join(tree, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    old = lines[number - 1]
    indent = old[:len(old) - len(old.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))


def build(tree, bench, folder, build_jobs, timeout):
    """Verilator build of one bench as the top; returns (ok, seconds, binary)."""
    obj = os.path.join(folder, "obj")
    if os.path.exists(obj):
        shutil.rmtree(obj)
    os.makedirs(obj)
    binary = os.path.join(obj, "Vtb")
    command = ["verilator"] + VERILATOR_FLAGS + [
        "-j", str(build_jobs), "--top-module", f"tb_{bench}",
        "-CFLAGS", f"-I{os.path.join(tree, 'sw')}", "--Mdir", obj, "-o", "Vtb",
        "-f", "rtl/cnk_top.f", "-f", "dv/tb/tb.f"] + C_SOURCES
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    start = time.time()
    log = os.path.join(folder, "build.log")
    # The compiler processes that Verilator starts end with it on a time-out
    with open(log, "w", encoding="utf-8") as handle:
        try:
            returncode = process_session.run(command, handle, timeout, cwd=tree, env=environment)
        except RuntimeError as error:
            handle.write(f"\n{error}\n")
            returncode = None
        ok = returncode == 0 and os.access(binary, os.X_OK)
    return ok, time.time() - start, binary


def run_test(tree, binary, test, folder, timeout):
    """Run one test with the project's runner; returns (verdict, detail, seconds)."""
    listing = os.path.join(folder, "one.tests")
    with open(listing, "w", encoding="utf-8") as handle:
        handle.write(test["line"] + "\n")
    empty_known = os.path.join(folder, "no_known_failures.txt")
    open(empty_known, "w", encoding="utf-8").close()
    command = [sys.executable, os.path.join(tree, "dv", "run_tests.py"), "--sim", binary,
               "--out", os.path.join(folder, "tests"), "--jobs", "1", "--timeout", str(timeout),
               "--list", listing, "--known", empty_known]
    start = time.time()
    result = subprocess.run(command, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            check=False)
    output = result.stdout.decode("utf-8", "replace")
    with open(os.path.join(folder, "run.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    spent = time.time() - start
    for line in output.splitlines():
        match = re.match(r"^(PASS|FAIL|KNOWN)\s+(\S+) \(\d+ s\)(?:: (.*))?$", line)
        if not match or match.group(2) == "model-selfcheck":
            continue
        if match.group(1) == "PASS":
            return "passed", "", spent
        reason = match.group(3) or ""
        if reason == "time-out":
            return "time-out", reason, spent
        if "TEST FAILED" in reason or "%Error" in reason or "Assertion failed" in reason:
            return "failed", reason, spent
        return "error", reason, spent
    tail = output.strip().splitlines()[-1:] or ["no output"]
    return "error", tail[0], spent


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=draw.TABLE)
    parser.add_argument("--build", required=True, help="scratch folder for the copies and builds")
    parser.add_argument("--jobs", type=int, default=2, help="builds and tests at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="compiler processes per build")
    parser.add_argument("--build-timeout", type=int, default=2400)
    parser.add_argument("--only", help="comma-separated row ids")
    parser.add_argument("--results", help="also write the outcome table here")
    parser.add_argument("--sby-timeout", type=int,
                        help="time limit of every sby run in seconds, instead of the one in"
                        " the proof table")
    args = parser.parse_args()

    start = time.time()
    _, rows = draw.read_table(args.table)
    if not rows:
        raise SystemExit(f"{args.table} has no rows")
    for row in rows:
        if row["outcome"] not in OUTCOMES:
            raise SystemExit(f"row {row['id']}: unknown outcome '{row['outcome']}'")
        if row["outcome"] and not row["reason"].strip():
            raise SystemExit(f"row {row['id']}: outcome {row['outcome']} without a reason")
    waivers = [row for row in rows if row["outcome"] == "waived"]
    proofs = prove.read_proofs()
    for row in rows:
        if row["outcome"] == "equivalent" and row["id"] not in proofs:
            raise SystemExit(f"row {row['id']} is marked equivalent but has no line in {prove.PROOFS}")
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    for tool in ("verilator", "yosys", "sby"):
        if not shutil.which(tool):
            raise SystemExit(f"missing tool: {tool}")
    scratch = os.path.abspath(args.build)
    os.makedirs(scratch, exist_ok=True)
    os.environ.setdefault("CCACHE_DIR", os.path.join(scratch, "ccache"))
    os.environ["CCACHE_BASEDIR"] = scratch
    tests = test_benches()
    say(f"mutants: {len(rows)} rows, {args.jobs} at once, "
        f"ccache {'on' if shutil.which('ccache') else 'not found, builds start from scratch'}")

    # Rows that cannot be placed are settled before any build
    outcome = {}
    numbers = {}
    for row in rows:
        if row["test"] not in tests and row["outcome"] != "equivalent":
            outcome[row["id"]] = ("no such test", row["test"])
            continue
        number = locate(row)
        if number is None:
            outcome[row["id"]] = ("line gone", f"no line '{row['old']}' within "
                                  f"{SEARCH_WINDOW} lines of {row['file']}:{row['line']}")
        else:
            numbers[row["id"]] = number

    # Unmutated bench builds: each named test must pass there first, and its
    # time sets the wall-clock limit of the mutant runs
    simulated = [row for row in rows if row["id"] in numbers and row["outcome"] != "equivalent"]
    benches = sorted({tests[row["test"]]["bench"] for row in simulated})
    base = {}

    def baseline(bench):
        folder = os.path.join(scratch, f"base_{bench}")
        os.makedirs(folder, exist_ok=True)
        tree = os.path.join(folder, "tree")
        copy_tree(tree)
        ok, seconds, binary = build(tree, bench, folder, args.build_jobs, args.build_timeout)
        say(f"base   {bench:5} build {'ok' if ok else 'FAILED'} in {seconds:.0f} s")
        return bench, ok, binary, tree

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for bench, ok, binary, tree in pool.map(baseline, benches):
            base[bench] = (ok, binary, tree)

    reference = {}

    def reference_run(name):
        bench = tests[name]["bench"]
        ok, binary, tree = base[bench]
        if not ok:
            return name, "error", "bench does not build unmutated", 0.0
        folder = os.path.join(scratch, f"base_{bench}", name)
        os.makedirs(folder, exist_ok=True)
        verdict, detail, seconds = run_test(tree, binary, tests[name], folder, 3600)
        say(f"base   {name} {verdict} in {seconds:.0f} s")
        return name, verdict, detail, seconds

    names = sorted({row["test"] for row in simulated})
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs * args.build_jobs)) as pool:
        for name, verdict, detail, seconds in pool.map(reference_run, names):
            reference[name] = (verdict, detail, seconds)

    def mutant(row):
        if row["outcome"] == "equivalent":
            folder = os.path.join(scratch, f"m{int(row['id']):03d}")
            verdict, detail, seconds = prove.prove(row, numbers[row["id"]], proofs[row["id"]], folder,
                                                   args.sby_timeout)
            return row["id"], (verdict, detail), 0.0, seconds
        test = tests[row["test"]]
        verdict, detail, seconds = reference[row["test"]]
        if verdict != "passed":
            return row["id"], ("test fails unmutated", detail), 0.0, 0.0
        folder = os.path.join(scratch, f"m{int(row['id']):03d}")
        os.makedirs(folder, exist_ok=True)
        tree = os.path.join(folder, "tree")
        copy_tree(tree)
        apply(tree, row, numbers[row["id"]])
        ok, build_seconds, binary = build(tree, test["bench"], folder, args.build_jobs,
                                          args.build_timeout)
        if not ok:
            return row["id"], ("build error", "see build.log"), build_seconds, 0.0
        limit = int(4 * seconds + 120)
        verdict, detail, run_seconds = run_test(tree, binary, test, folder, limit)
        shutil.rmtree(os.path.join(folder, "obj"), ignore_errors=True)
        shutil.rmtree(tree, ignore_errors=True)
        result = {"failed": "killed", "passed": "survived", "time-out": "time-out"}.get(verdict, "error")
        return row["id"], (result, detail), build_seconds, run_seconds

    # Proofs start first
    runnable = [row for row in rows if row["id"] in numbers]
    runnable.sort(key=lambda row: row["outcome"] != "equivalent")
    proved = {row["id"] for row in runnable if row["outcome"] == "equivalent"}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row_id, result, build_seconds, run_seconds in pool.map(mutant, runnable):
            outcome[row_id] = result
            if row_id in proved:
                timing = f"proof {run_seconds:.0f} s"
            else:
                timing = f"build {build_seconds:.0f} s, test {run_seconds:.0f} s"
            say(f"mutant {row_id:>3} {result[0]} ({timing}){': ' + result[1] if result[1] else ''}")

    # Outcome table
    lines = ["\t".join(["id", "unit", "file", "line", "class", "operator", "test", "outcome", "detail"])]
    failures = 0
    counts = {}
    # A survivor passes only with one of at most MAX_WAIVERS waivers or with a
    # proof that sby reports as PASS, each with its reason in the table. A row
    # marked survivor is an open known issue: it does not fail the run, and the
    # README lists it.
    known_survivors = []
    for row in rows:
        state, detail = outcome[row["id"]]
        if state == "survived" and row["outcome"] == "waived":
            state = "survived, waived"
            detail = row["reason"].strip()
        elif state == "survived" and row["outcome"] == "survivor":
            state = "survived, known issue"
            detail = row["reason"].strip()
            known_survivors.append(row["id"])
        elif state == "killed" and row["outcome"] == "survivor":
            print(f"note: row {row['id']} is marked survivor but was killed")
        if state not in ("killed", "survived, waived", "survived, known issue", "equivalent"):
            failures += 1
        counts[state] = counts.get(state, 0) + 1
        place = str(numbers.get(row["id"], row["line"]))
        detail = detail.replace("\t", " ").replace(scratch + os.sep, "")
        lines.append("\t".join([row["id"], row["unit"], row["file"], place, row["class"],
                                row["operator"], row["test"], state, detail]))
    print()
    width = [max(len(line.split("\t")[column]) for line in lines) for column in range(8)]
    for line in lines:
        fields = line.split("\t")
        print("  ".join(fields[column].ljust(width[column]) for column in range(8)) +
              ("  " + fields[8] if fields[8] else ""))
    summary = ", ".join(f"{count} {state}" for state, count in sorted(counts.items()))
    elapsed = time.time() - start
    print(f"\nmutants: {summary}; {elapsed:.0f} s")
    if args.results:
        with open(args.results, "w", encoding="utf-8") as handle:
            handle.write("# Outcome of every row of dv/mutants/mutants.tsv, written by "
                         "dv/mutants/run.py\n")
            handle.write("\n".join(lines) + "\n")
            handle.write(f"# {summary}\n")
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        return 1
    if known_survivors:
        print(f"mutants: rows {', '.join(known_survivors)} survive and are listed as known issues")
    if failures:
        print(f"mutants: {failures} rows neither killed nor waived")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
